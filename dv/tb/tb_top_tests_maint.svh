// Top-level gap move, scrub, refresh and migration tests, included in tb_top

task automatic run_maint_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
