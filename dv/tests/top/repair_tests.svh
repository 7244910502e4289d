// End-to-end test, repair and retest

// Home-node traffic through every collar with no repair
task automatic repair_fn_traffic();
  wait_loaded();
  fn_clear_stats();
  fn_enable = 1'b1;
  tb_idle(3000);
  fn_enable = 1'b0;
  tb_idle(4);
  tb_check(fn_min_checked('1) >= 20, $sformatf(
           "only %0d reads checked on some memory", fn_min_checked('1)));
endtask

// DISPATCH
task automatic repair_dispatch(input string name, output bit found);
  found = 1'b1;
  case (name)
    "repair_fn_traffic": repair_fn_traffic();
    default:             found = 1'b0;
  endcase
endtask
