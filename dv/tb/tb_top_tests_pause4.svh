// Top-level tests of the restore's lent reads and retries, included in tb_top

task automatic run_pause4_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
