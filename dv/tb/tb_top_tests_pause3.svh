// Top-level tests of the 1.0 wait bounds with lending at its reset setting, included in tb_top

task automatic run_pause3_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
