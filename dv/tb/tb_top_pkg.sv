// Error count and time base shared by the top-level testbench classes
`timescale 1ns / 1ps
package tb_top_pkg;

  int unsigned errors = 0;
  int unsigned error_limit = 20;

  function automatic void report_error(input string text);
    errors++;
    if (errors <= error_limit) begin
      $error("%0t: %s", $realtime, text);
    end
  endfunction

  // Model time in picoseconds
  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

endpackage
