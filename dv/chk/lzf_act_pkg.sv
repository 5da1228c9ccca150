// Flop-enable activity counters shared by every bound lzf_reg checker
package lzf_act_pkg;

  longint unsigned active_bits = 0;
  longint unsigned total_bits = 0;
  longint unsigned cycles = 0;
  bit counting = 0;

  // Only flops whose hierarchical path contains scope are counted (empty for
  // all). Each checker matches its path once per start().
  string scope = "";
  int unsigned generation = 0;

  // Every bound flop, clocked or not, for the bits in scope
  string declared_paths[$];
  int unsigned declared_widths[$];

  // Controllers whose power manager counts every flop bit on the free clock.
  // Behind a clock gate a flop sees no edge, so it counts as inactive there.
  string ticker_prefixes[$];

  function automatic void declare(input string path, input int unsigned bits);
    declared_paths.push_back(path);
    declared_widths.push_back(bits);
  endfunction

  function automatic void add(input int unsigned bits, input bit en);
    total_bits += bits;
    if (en) begin
      active_bits += bits;
    end
  endfunction

  function automatic void add_active(input int unsigned bits, input bit en);
    if (en) begin
      active_bits += bits;
    end
  endfunction

  function automatic void declare_ticker(input string prefix);
    ticker_prefixes.push_back(prefix);
  endfunction

  function automatic bit starts_with(input string path, input string prefix);
    return (path.len() >= prefix.len()) && (path.substr(0, prefix.len() - 1) == prefix);
  endfunction

  function automatic bit under_ticker(input string path);
    foreach (ticker_prefixes[k]) begin
      if (starts_with(path, ticker_prefixes[k])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Bits in scope below one controller, all of which one free-clock edge counts
  function automatic longint unsigned prefix_bits(input string prefix);
    longint unsigned bits = 0;
    foreach (declared_paths[k]) begin
      if (starts_with(declared_paths[k], prefix) && in_scope(declared_paths[k])) begin
        bits += declared_widths[k];
      end
    end
    return bits;
  endfunction

  function automatic void tick(input longint unsigned bits);
    total_bits += bits;
  endfunction

  function automatic void start(input string under = "");
    active_bits = 0;
    total_bits = 0;
    cycles = 0;
    scope = under;
    generation++;
    counting = 1;
  endfunction

  function automatic void stop();
    counting = 0;
  endfunction

  function automatic bit in_scope(input string path);
    if (scope.len() == 0) begin
      return 1'b1;
    end
    for (int k = 0; k + scope.len() <= path.len(); k++) begin
      if (path.substr(k, k + scope.len() - 1) == scope) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned scope_bits();
    longint unsigned bits = 0;
    foreach (declared_paths[k]) begin
      if (in_scope(declared_paths[k])) begin
        bits += declared_widths[k];
      end
    end
    return bits;
  endfunction

  // Average share of enabled flop bits per cycle, in percent
  function automatic real active_percent();
    if (total_bits == 0) begin
      return -1.0;
    end
    return 100.0 * real'(active_bits) / real'(total_bits);
  endfunction

endpackage
