Design review
=============

The plan was reviewed before design work by reviewers who worked concrete
cases through it: operations meeting on the same state, full tables, errors
and resets in mid-operation, and the budgets. That review gave cases 1 to 14
and a second review of the plan cases 15 to 18. Each later change to the
architecture was reviewed the same way:

* one search-and-check engine per lane, cases 19 to 23;
* run-time repair from the ECC error log, cases 24 to 28;
* the Vmin sweep, cases 29 to 34;
* the ROM signature and CAM tests, cases 35 to 38.

Each finding below has its failing case, its severity, the fix now in the
design or the reason for none, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A data buffer has a stuck bit in row 7 and one in unused spare row 0.
       The spare is rejected and the bit goes to a spare column, but a retest
       that reads spare row 0 again fails every pass.
     - serious
     - A retest covers the logical rows and bits only.
     - ``repair_defective_spare_row_retest``, ``repair_spare_col_defect``
   * - 2
     - An in-system test of tag memory 8 alone enables a global row, which
       also steers memories 9 to 11 holding live data.
     - serious
     - Global rows are allocatable only when all four blocks of the group are
       in the run.
     - ``group_partial_no_global``; analyzer bench ``group_partial``
   * - 3
     - A chain readout during a retest with the home node running rotates
       live steering, and an abandoned readout leaves the chain rotated.
     - serious
     - Chain operations only with lanes and fuse controller idle and the home
       node unreleased or quiesced; the operation holds the bus, shifts
       exactly the chain length and always completes.
     - ``chain_readout``, ``chain_refused_busy``, ``chain_load_abandon``; proof ``dv/formal/abr_repair_chain.sby``
   * - 4
     - Tag row 37 fails at bits 3, 20 and 61 in three words. With two column
       slots per entry bit 61 was dropped and the memory reported repaired.
     - serious
     - Entries hold three column identifiers, and a row is must-repair past
       the smaller of its slots and the columns that could serve it.
     - ``repair_tag_row_three_columns``; analyzer bench ``tag_three_words``, ``tag_three_words_rows``; every repair checked against the full map in ``rate_*``
   * - 5
     - The area estimate exceeded the budget, mostly from a registered read
       word per collar and four lanes of analyzers.
     - serious
     - Compare off the macro output and register only the summary, two lanes
       by default, ratio judged against the bit-density macro area.
     - ``make synth``
   * - 6
     - A bit-line fault in a fast-row read element gives records on rows r,
       r+1, r+2 in consecutive cycles. Without forwarding two of them take
       the same entry and a record is lost.
     - serious
     - Every record sees every earlier one. A record is looked up and merged
       in one cycle against the tables as the record ahead of it left them.
     - ``repair_bitline_fast_row``, ``repair_bitline_fast_col``; analyzer bench ``back_to_back``, ``bitline_fast_row``, ``bitline_fast_col``
   * - 7
     - A tag-group search over every row set overran 2,000 cycles sevenfold.
     - serious
     - Extra rows per block limited to the global rows left over, one
       candidate per cycle, one deadline for the whole analysis.
     - ``rate_tag_group`` (worst analysis cycles printed against 2,000 for every shape by ``rate_*``), ``group_cycle_cap``; analyzer bench ``group_cap``
   * - 8
     - A reset while a header is programmed leaves a word that fails its
       complement check, and every later session writes over it.
     - serious
     - Header holds its length with its complement, a broken header is
       skipped as one word, a bad trailer by the length, and the append
       pointer lies past both.
     - ``fuse_reset_header``, ``fuse_reset_payload``, ``fuse_reset_trailer``; unit bench ``fuse_unit_walk``
   * - 9
     - A start over the TAP at cycle 20 races the power-up broadcast for the
       same spare.
     - serious
     - Start, record writes and chain operations are refused until the
       broadcast is done.
     - ``repair_start_before_broadcast``, ``regs_start_gate``, ``tap_start_during_broadcast``
   * - 10
     - A data-buffer spare column slot stuck on every row fails the direct
       reads of both spare rows at bit 144, which rejected both spare rows.
     - minor
     - A direct spare-row failure counts against the row only at logical bit
       positions.
     - ``repair_stuck_slot_spare_rows``; analyzer bench ``spare_defects``
   * - 11
     - A word-line defect failing bits 0 to 82 of a tag row rejected common
       column 1 although the row goes to a spare row.
     - minor
     - A slot failure on a must-repair row does not reject the column.
     - ``repair_wordline_four_blocks``, ``group_wordline_common_free``; analyzer bench ``slot_on_must_row``, ``tag_wordline_slots``, ``group_wordline_commons``
   * - 12
     - Ready was tied both to the broadcast (8,000 cycles) and to the
       self-test (over 40,000 cycles).
     - minor
     - Repair-loaded meets the 8,000-cycle target, and ready follows it or,
       with the strap set, the self-test.
     - ``fuse_powerup_full`` and ``fuse_unit_powerup`` (repair-loaded within 8,000 cycles), ``selftest_strap_faults`` (strap set, faults injected, ``ready_o`` low until the self-test ends, then repaired status), ``selftest_strap_low`` (``ready_o`` with ``repair_loaded_o``, no run); ``regs_start_gate``
   * - 13
     - A bitmap depth per shape is not real, since any lane serves any shape.
     - minor
     - The depth is the largest the sweep picks for any shape.
     - ``make sweep``
   * - 14
     - With a budget of 3 a group of four never fits, and a lowered budget
       made the headroom negative.
     - minor
     - Launch test on min(enabled, budget), headroom floored at zero.
     - ``repair_budget_1``, ``repair_budget_3``, ``repair_budget_4``, ``repair_budget_change``
   * - 15
     - A data buffer with bit line 7 stuck at 0 and three bad bits in row 20.
       Direct reads of both unused spare rows fail at bit 7, both are
       rejected, and the repairable memory is called unrepairable.
     - serious
     - An unused spare row keeps its failing columns and is rejected only if
       one of them is left unreplaced. Slot failures on rejected, used or
       must-repair rows are ignored.
     - ``repair_bitline_spare_rows``; analyzer bench ``dbuf_bitline_spares``, ``defective_spare_row``
   * - 16
     - Ready rises when the broadcast ends, which is also when a start is
       first accepted, so an ordinary start overwrites live directory data,
       and chain operations can never run.
     - serious
     - A software quiesce request in every build. Start, record writes and
       chain operations are accepted only with the home node unreleased or
       quiesced, and nothing conflicting running.
     - ``regs_quiesce``, ``regs_start_gate``
   * - 17
     - A header fuse that fails to blow is found only at the final verify,
       after the payload is written behind it, and at the next power-up the
       payload can be read as headers that hide a later good insertion.
     - serious
     - The header is read back before anything after it is written. A bad
       header leaves the following words blank and the insertion restarts at
       the next word.
     - ``fuse_header_stuck``, ``fuse_payload_stuck``; unit bench ``fuse_unit_errors``
   * - 18
     - A chain load of 54 words whose requester is reset after 20 words
       either holds the bus forever or leaves a partial image live.
     - serious
     - On a requester reset or a time-out the chain shifts a full image of
       zeros, the fuses are broadcast again and the load is flagged failed,
       with the home node kept off the memories until then.
     - ``chain_load_abandon``, ``chain_load``
   * - 19
     - A tag group with every block in the run has five single-bit faults in
       block 0, on five rows and five bits. With no global row chosen, two
       global rows are left over, and the common-column needs for 0 and 1
       extra rows take all 26 row sets of three or fewer. A cap of 2,000
       cycles shared by four searches for each of 22 global choices leaves
       about 22 cycles a search, so the search gives up on a map that the
       exhaustive solver repairs.
     - serious
     - One deadline for the whole analysis of a group, counted from the last
       element, and no cap per search.
     - ``rate_tag_group`` (worst analysis cycles printed against 2,000, as
       every ``rate_*`` test does for its shape), ``group_block0_five_singles``,
       analyzer bench ``group_five_singles_deadline``
   * - 20
     - An in-system test of tag block 2 alone needs a common column, while
       an earlier insertion gave common column 0 to block 0. A lane that knew
       only block 2's own spares would pick common column 0, the bus would
       refuse it, and every pass would repeat it.
     - serious
     - A tag collar reports both common columns and the global rows, each
       with the block it serves.
     - ``group_one_block_next_common``
   * - 21
     - Common slot 0 is defective in blocks 2 and 3, and each block needs one
       common column without an extra row. The counts alone fit two common
       columns, but one of them would be slot 0 where it is defective.
     - minor
     - The allocator matches common columns to blocks by each block's sound
       slots.
     - ``group_common_slot0_defective``
   * - 22
     - The search engine with its slot multiplexer is at least 340 um2, over
       a budget line of 300 um2.
     - minor
     - The line is 350 um2, paid for by lower lines for the tracker collar,
       the group allocator and the fuse controller.
     - ``make synth`` (per-unit table)
   * - 23
     - Software writes a repair record for a memory that a running lane is
       analyzing, and the lane later picks the same spare and is refused.
     - minor
     - Record writes are refused while the access is not open, which
       includes any run in flight.
     - ``regs_pslverr``; register bench ``regs_errors``
   * - 24
     - Tag bank 9 logs an uncorrectable error at row r. Local spare row 0
       takes the row and the migration copies the two wrong bits into it. If
       the entry were freed, the next read would log the same error, and the
       re-repair rule would move row r to spare row 1 and then to both global
       rows, so one data error would use every row spare of the group.
     - serious
     - A repaired entry becomes scrub pending, covers what its spare replaced
       (memory and row, group and row, or memory and bit), absorbs and counts
       the records inside it, frees the other entries inside it, and is
       released by software after the home node's scrub. The home node is
       expected to write a corrected word back before it reports it.
     - ``ecc_scrub_uncorrectable`` (top level); ECC log bench
       ``ecclog_scrub_local_row``, ``ecclog_scrub_global_row``,
       ``ecclog_scrub_column``
   * - 25
     - Tracker 44 had spare row 0 found defective in production, and the
       fuses hold only its two column records. A run-time repair of a stuck
       cell in row 20 would take the dead spare row 0 by rising priority, and
       the four migrated words would read back with many wrong bits.
     - serious
     - Every run-time repair runs a spare test that keeps the data before the
       analysis: unused spare rows by direct access, unused column slots by
       read-and-write-back sweeps. Only unused spares are compared, and their
       failures mark them defective by the existing rules.
     - ``ecc_spare_test_defects`` (top level)
   * - 26
     - Tracker 40 has no spare left, and a failing bit line gives a new
       location at every word read. Each one is confirmed and kept as
       unrepairable, and after eight the table has no entry to replace, so
       every later record of all 48 memories is dropped.
     - serious
     - An unrepairable memory keeps one entry that covers the whole memory
       and absorbs its records. Its other entries are freed, and software
       frees the entry with ``ECC_CMD.UNBLOCK``.
     - ``ecc_unrep_bitline`` (top level); ECC log bench
       ``ecclog_unrepairable``
   * - 27
     - A core reset alone, and an uncorrectable record taken in the first
       cycle after the release. A run-time repair would start while the
       power-up broadcast still restores fused repairs, pick a spare that a
       fuse record enables later, and one of the two records would be
       refused.
     - serious
     - No record is kept and no repair starts while ``ready_o`` is low.
       Records taken then are counted as dropped.
     - ``ecc_records_after_reset`` (top level); ECC log bench
       ``ecclog_dropped``, ``ecclog_reset``
   * - 28
     - The table of 8 entries with its comparators and counts, and a copy
       path at every logical bit of the 48 collars, cost about 600 to
       800 um2, which has no budget line and raises the area further past 4%.
     - serious
     - Budget lines for the log and its sequence (250 um2) and for the collar
       copy path (450 um2). The feature is the build option ``HasEccLog``,
       default built, and ``make synth`` reports the area with and without
       it. The 4% target stands.
     - ``make synth`` of the default build and of the build with
       ``HasEccLog`` at 0, per-unit table: the log and its sequence add
       841.9 um2 and the collar copy path 1,615.2 um2, both over their lines
       and listed in the README; ``ecc_no_option`` runs the build without
       the option
   * - 29
     - Level 30 is requested from a slow regulator and the rise time-out
       withdraws the request while the acknowledge is still low. The sweep
       ends at once, a new sweep at level 50 or a ``CMD.START`` is taken a
       few cycles later, and the late answer to the old request makes that
       run test at level 30.
     - serious
     - A low request with a low acknowledge means a nominal supply: a
       regulator that has left nominal raises the acknowledge within its
       response bound of 16 cycles after a withdrawn request and drops it at
       nominal. The supply is nominal only 19 cycles after every falling
       request, and starts wait for it.
     - ``vmin_late_answer``, ``vmin_timeout_rise``
   * - 30
     - After level 30 the acknowledge never falls. With ``BUSY`` held every
       start and run-time repair waits for a core reset. With ``BUSY``
       dropped a ``CMD.START`` in repair mode spends spares on cells that
       fail only below nominal, and fuse programming makes them permanent.
     - serious
     - ``BUSY`` falls when the sweep ends, whatever the outcome. The
       supply-nominal status refuses ``CMD.START``, the in-system test, the
       dump and a new sweep, and holds the self-test and the run-time repair,
       while the supply is not nominal.
     - ``vmin_ack_held``, ``vmin_timeout_fall``
   * - 31
     - A core reset during the run of level 20. The request and the level
       code reset together, so the code may change while the regulator still
       sees the request high, and after the release the self-test or a start
       runs while the supply is still returning and repairs weak cells.
     - serious
     - The regulator samples the level code only at a rising request. The
       acknowledge synchronizer resets to one, and the supply-nominal status
       holds the self-test and every start until the acknowledge reads low
       and the response bound has passed.
     - ``vmin_reset_steps``
   * - 32
     - Level 30 overwrites the level 32 of memory 7, then a stop or a falling
       acknowledge arrives before the request falls. The level should be
       discarded but 32 is lost, and an acknowledge that falls in the last
       cycles of the run is seen only after the log was written.
     - minor
     - A level commits two cycles after its run ends normally, and only if
       the synchronized acknowledge was high in every cycle of the run and
       the wait. A stop after the commit keeps the level, and a committed
       level is never taken back.
     - ``vmin_commit_boundary``, ``vmin_stop_steps``, ``vmin_ack_drop``
   * - 33
     - First level 5, last level 0, step 2. After level 1 the next level is
       minus 1, which the 6-bit code holds as 63, not below 0, so the sweep
       requests the highest voltage and runs on.
     - minor
     - The next level is computed with a borrow, and a borrow ends the sweep.
     - ``vmin_step_borrow``, ``vmin_step_large``
   * - 34
     - 384 log flops, a select per field, a 48-way read select and the
       sequencer come to at least 220 um2 and about 300 um2 with resettable
       state, over the 200 um2 line.
     - minor
     - The line is 300 um2, with only the state bits reset. The 4% target
       stands.
     - ``make synth`` of the default build and of the build with ``HasVmin``
       at 0, per-unit table: the option adds 438.3 um2 (``abr_vmin`` 355.3),
       over the line and listed in the README; ``vmin_no_option`` runs the
       build without the option
   * - 35
     - With every unit on its line the release lines sum to 10,570 um2, and
       the four later lines add 1,350 um2, which is 4.5% of the served area
       before any overrun. The ROM and CAM line of 350 um2 also leaves out a
       first-failure record for each of six instances and the registered test
       command, about 80 um2 more.
     - serious
     - One first failure and one count per run instead of one per instance,
       and the command registered in ``abr_romcam`` with the write data and
       the search key on one field. The line is 430 um2 from the recount. The
       later lines take the table past 4%, and the target stands, judged on
       the default build.
     - ``make synth`` of the default build and of the build with
       ``HasRomCam`` at 0, per-unit table: the unit and its six collars come
       to 405.0 um2, within the line; ``romcam_no_option`` runs the build
       without the option
   * - 36
     - ``MEM_EN`` zero and every ROM and CAM enabled, then a sweep start.
       ``CMD.START`` accepts such a run, and no sweep run includes group 12,
       so every level would run an empty run while the supply moves.
     - minor
     - A sweep looks at ``MEM_EN`` alone, and ``MEM_EN`` zero ends it at once
       with the done outcome, as before.
     - ``romcam_sweep_mem_en_zero`` (top level)
   * - 37
     - An in-system test of CAM 2. The match-line phase leaves all 64
       entries valid with test patterns, and after the quiesce the home
       node's requests conflict with entries that no tracker owns. A stop in
       mid-sequence leaves the same.
     - minor
     - The phase with the valid bit clear runs last, and a stopped CAM writes
       every entry invalid before the group ends. After a core reset the home
       node clears its CAMs.
     - ``romcam_cam_invalid_after_full``, ``romcam_stop_each_cam_phase``
       (top level)
   * - 38
     - The ROM signature read after power-up, before any ROM test, returns
       the unreset MISR, and after a core reset in mid-test a partial fold.
     - minor
     - A resettable valid flag with the ROM index goes with the signature. It
       is set at the final check and cleared by a core reset and at the start
       of a ROM test, and the signature reads zero while it is clear.
     - ``romcam_signature_valid_flag`` (top level)

The review of the ROM signature and CAM tests left one question to the
layout: whether the ROM and CAM command and return paths need a register at
the collar. They do not. The routed ``romcam`` unit meets setup on every
path at both corners, and in the run that timed the four paths one by one
each kept at least 1,263 ps of setup slack at WC, so the group 12 figures of
the interface specification stand without the extra stage.
