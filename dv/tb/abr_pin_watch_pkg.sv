// Core reset and pin findings shared by the bench and its array models.
package abr_pin_watch_pkg;

  // Core reset as the top-level bench drives it, high in every other bench
  logic core_rst_n = 1'b1;

  // Reset windows judged by the array models, and the pin moves found in them
  int unsigned windows = 0;
  string moves[$];

  // One model's window, from the fall of the reset to the edge at now. A move
  // stamped at now comes from that edge and is outside the window. Only the
  // top-level bench reads the findings, so the design's lint drops the loop.
  /* verilator lint_off UNUSEDLOOP */
  function automatic void judge(input string name, input realtime fall, input realtime now,
                                input realtime stamps[$], input string pins[$]);
    windows++;
    foreach (stamps[i]) begin
      if (stamps[i] >= fall && stamps[i] < now) begin
        moves.push_back($sformatf(
                        "%s:%s moved at %t, %t after rst_ni fell and %t before the edge",
                        name,
                        pins[i],
                        stamps[i],
                        stamps[i] - fall,
                        now - stamps[i]
                        ));
        return;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDLOOP */

endpackage
