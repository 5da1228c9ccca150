// Flop-enable activity counters shared by every bound lzf_reg checker
package lzf_act_pkg;

  longint unsigned active_bits = 0;
  longint unsigned total_bits = 0;
  longint unsigned cycles = 0;
  bit counting = 0;

  function automatic void add(input int unsigned bits, input bit en);
    total_bits += bits;
    if (en) begin
      active_bits += bits;
    end
  endfunction

  function automatic void start();
    active_bits = 0;
    total_bits = 0;
    cycles = 0;
    counting = 1;
  endfunction

  function automatic void stop();
    counting = 0;
  endfunction

  // Average share of enabled flop bits per cycle, in percent
  function automatic real active_percent();
    if (total_bits == 0) begin
      return -1.0;
    end
    return 100.0 * real'(active_bits) / real'(total_bits);
  endfunction

endpackage
