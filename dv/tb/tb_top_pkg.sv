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

  // Cover points, counted by name and listed at the end of a test
  int unsigned cover_counts[string];

  function automatic void cover_hit(input string name);
    if (cover_counts.exists(name)) cover_counts[name]++;
    else cover_counts[name] = 1;
  endfunction

  function automatic void cover_report();
    string name;
    if (cover_counts.first(name)) begin
      do $display("COVER %s %0d", name, cover_counts[name]); while (cover_counts.next(name));
    end
  endfunction

  // Model time in picoseconds
  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

endpackage
