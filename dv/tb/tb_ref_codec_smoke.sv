// Round trips through the reference codec over DPI
module tb_ref_codec_smoke;
  import lzf_ref_codec_pkg::*;

  localparam int LINES = 16;

  int errors;

  // Decode and compare one line
  task automatic check_line(input bit [583:0] levels, input bit region_fmt,
                            input bit [511:0] expected_data, input bit [7:0] expected_flags,
                            input bit expected_fmt, input int expected_odd,
                            input int expected_even, input int expected_bits,
                            input string label);
    bit [511:0] data;
    int odd_status;
    int even_status;
    int even_bits;
    bit fmt;
    bit [7:0] flags;

    lzf_ref_decode(levels, region_fmt, data, odd_status, even_status, even_bits, fmt, flags);
    if (odd_status != expected_odd || even_status != expected_even ||
        even_bits != expected_bits) begin
      $display("FAIL %s: status odd %0d even %0d bits %0d, expected %0d %0d %0d", label,
               odd_status, even_status, even_bits, expected_odd, expected_even, expected_bits);
      errors++;
    end else if (expected_odd != REF_UNCORR && expected_even != REF_UNCORR &&
                 (data != expected_data || flags != expected_flags || fmt != expected_fmt)) begin
      $display("FAIL %s: data, flags or format differ", label);
      errors++;
    end
  endtask

  initial begin
    bit [511:0] data;
    bit [7:0] flags;
    bit fmt;
    bit [583:0] levels;
    bit [583:0] corrupted;
    int first;
    int second;

    errors = 0;
    for (int line = 0; line < LINES; line++) begin
      // Fixed patterns first, then pseudo-random lines
      case (line)
        0: data = '0;
        1: data = '1;
        default: for (int word = 0; word < 16; word++) data[32*word+:32] = $urandom();
      endcase
      flags = (line < 2) ? 8'h00 : 8'($urandom());
      fmt = line[0];
      lzf_ref_encode(data, flags, fmt, levels);

      // Pad cells hold the SET level
      for (int i = (fmt ? 292 : 275); i < 292; i++) begin
        if (i >= 275 && levels[2*i+:2] != 2'b11 ||
            i == 274 && !fmt && levels[2*i] != levels[2*i+1]) begin
          $display("FAIL line %0d: pad first %0d holds %b", line, i, levels[2*i+:2]);
          errors++;
        end
      end

      check_line(levels, !fmt, data, flags, fmt, REF_CLEAN, REF_CLEAN, 0, "clean");

      // One odd error
      first = $urandom_range(274, 0);
      corrupted = levels;
      corrupted[2*first+1] = !corrupted[2*first+1];
      corrupted[2*first] = !corrupted[2*first];
      check_line(corrupted, fmt, data, flags, fmt, REF_CORR, REF_CLEAN, 0, "odd single");

      // Two even errors
      first = $urandom_range(fmt ? 291 : 273, 0);
      second = (first + 1 + $urandom_range(100, 0)) % (fmt ? 292 : 274);
      corrupted = levels;
      corrupted[2*first] = !corrupted[2*first];
      corrupted[2*second] = !corrupted[2*second];
      check_line(corrupted, fmt, data, flags, fmt, REF_CLEAN, REF_CORR, 2, "even double");

      // Two odd errors are detected
      second = (first + 7) % 275;
      first = first % 275;
      corrupted = levels;
      corrupted[2*first+1] = !corrupted[2*first+1];
      corrupted[2*first] = !corrupted[2*first];
      corrupted[2*second+1] = !corrupted[2*second+1];
      corrupted[2*second] = !corrupted[2*second];
      check_line(corrupted, fmt, data, flags, fmt, REF_UNCORR, REF_CLEAN, 0, "odd double");
    end

    if (errors == 0) begin
      $display("PASS tb_ref_codec_smoke: %0d lines", LINES);
    end else begin
      $display("FAIL tb_ref_codec_smoke: %0d errors", errors);
      $fatal(1, "reference codec smoke test failed");
    end
    $finish;
  end

endmodule
