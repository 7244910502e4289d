# Arcturus-BISR

Memory built-in self-test and self-repair for the 48 SRAMs of a directory home
node: March tests at speed, failure collection at full rate, redundancy
analysis and soft repair with retest, in SystemVerilog for ASAP7 at 400 MHz.

```
        APB4                         TAP (not built)
          |                             |
    abr_apb_regs ----------------------+
          |
    abr_scheduler ----------------------------+
     |          |                              |
  lane 0 ... lane N-1                          |
  +------------------------+                   |
  | abr_march_engine       |                   |
  | abr_fail_collect       |             abr_repair_bus <-- abr_fuse_ctrl
  | abr_local_analyzer x 4 |                   |
  +------------------------+                   |
     | commands     ^ failure summaries        |
  abr_group_cmd     |                          v
     |              |            repair registers, abr_group_repair x 8
  abr_collar x 48 --+----------------------------
     |
  abr_ram (testbench array model, or ASAP7 fakeram7 tiles)
```

## Features

The specification is in `doc/interface.rst`, the design in
`doc/architecture.rst`, the registers in `doc/registers.rst` (generated with
`sw/abr_regs.h` from `sw/abr_regs.yml`).

## Test command

```
make ci
```

It runs `make lint`, `make elab`, `make test` and `make mutants` and ends with
one `N passed, N failed` line. `.ci/run` installs what these use and calls it.

## Measured results

## Known issues
