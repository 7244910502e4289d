// Core reset and pin findings shared by the bench and its array models.
package abr_pin_watch_pkg;

  // Core reset as the top-level bench drives it, high in every other bench
  logic core_rst_n = 1'b1;

  // Reset windows judged by the array models, and the pin moves found in them
  int unsigned windows = 0;
  string moves[$];

  // RESET WINDOW
  // No pin of a model may move from a fall of the core reset to the next
  // rising edge. A pin that the fall moves changes in the fall's own time
  // step, before or after the fall is seen, so every move is stamped and the
  // window is judged at the edge. A move stamped at the edge's own time comes
  // from that edge and is outside the window. The power-up reset falls before
  // the first edge and is not judged. Only the top-level bench reads the
  // findings, so the design's lint drops the loop.
  /* verilator lint_off UNUSEDLOOP */
  /* verilator lint_off DECLFILENAME */
  class reset_window;
    realtime edge_time     = 0.0;
    realtime fall_time     = -1.0;
    bit      edge_seen     = 1'b0;
    realtime stamps   [$];
    string   pins     [$];

    function void fall();
      fall_time = $realtime;
    endfunction

    // Pins named in moved changed at this time
    function void note(input string moved);
      if (moved == "" || $realtime <= edge_time) return;
      if (stamps.size() != 0 && stamps[$] <= edge_time) begin
        stamps.delete();
        pins.delete();
      end
      stamps.push_back($realtime);
      pins.push_back(moved);
    endfunction

    // At a rising edge, true when a fall of the reset came since the last one
    function bit clock_edge();
      clock_edge = edge_seen && fall_time > edge_time;
      edge_time  = $realtime;
      edge_seen  = 1'b1;
    endfunction

    function void judge(input string name);
      windows++;
      foreach (stamps[i]) begin
        if (stamps[i] >= fall_time && stamps[i] < $realtime) begin
          moves.push_back($sformatf(
                          "%s:%s moved at %t, %t after rst_ni fell and %t before the edge",
                          name,
                          pins[i],
                          stamps[i],
                          stamps[i] - fall_time,
                          $realtime - stamps[i]
                          ));
          return;
        end
      end
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDLOOP */

endpackage
