// Top-level tests of retries racing programs and of a macro that holds its ready low, included in tb_top

task automatic run_retry_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
