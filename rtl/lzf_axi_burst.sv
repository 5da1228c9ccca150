// Legality of an AXI burst against the one-line rule
module lzf_axi_burst
  import lzf_pkg::*;
(
    input  logic [LINE_OFFSET_W-1:0] offset_i,
    input  logic [              7:0] len_i,
    input  logic [              2:0] size_i,
    input  logic [              1:0] burst_i,
    output logic                     legal_o
);

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam int unsigned SIZES = 4;

  logic size_ok;
  logic [LINE_OFFSET_W-1:0] size_mask;
  logic [SIZES-1:0] incr_fits;
  logic wrap_len_ok;
  logic wrap_fits;
  logic incr_ok;
  logic wrap_ok;

  assign size_ok   = (size_i <= 3'd3);
  assign size_mask = LINE_OFFSET_W'((1 << size_i[1:0]) - 1);

  // An INCR burst of size s fits when (offset >> s) + len + 1 <= 64 >> s, that is
  // when len fits in 6 - s bits and is at most the complement of offset >> s. We
  // compare for every size at once and let the size pick, because the AR and AW
  // handshakes wait on this result.
  for (genvar s = 0; s < SIZES; s++) begin : g_size
    localparam int unsigned BEATS_W = LINE_OFFSET_W - s;

    assign incr_fits[s] = (len_i[7:BEATS_W] == '0)
        && (len_i[BEATS_W-1:0] <= ~offset_i[LINE_OFFSET_W-1:s]);
  end

  // Wrap lengths of 2 to 16 beats fit in a line, except 16 beats of 8 bytes
  assign wrap_len_ok = (len_i == 8'd1) || (len_i == 8'd3) || (len_i == 8'd7) || (len_i == 8'd15);
  assign wrap_fits = !((size_i[1:0] == 2'd3) && (len_i == 8'd15));

  assign incr_ok = (burst_i == BURST_INCR) && incr_fits[size_i[1:0]];
  assign wrap_ok = (burst_i == BURST_WRAP) && wrap_len_ok && ((offset_i & size_mask) == '0)
      && wrap_fits;

  assign legal_o = size_ok && (incr_ok || wrap_ok);

endmodule
