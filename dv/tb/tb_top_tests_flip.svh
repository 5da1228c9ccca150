// Top-level flip engine and retirement tests, included in tb_top

task automatic run_flip_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
