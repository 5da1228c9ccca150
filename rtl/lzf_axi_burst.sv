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
  localparam int unsigned SPAN_W = 12;

  logic size_ok;
  logic [LINE_OFFSET_W-1:0] size_mask;
  logic [LINE_OFFSET_W-1:0] aligned;
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] incr_end;
  logic wrap_len_ok;
  logic incr_ok;
  logic wrap_ok;

  assign size_ok = (size_i <= 3'd3);
  assign size_mask = LINE_OFFSET_W'((1 << size_i[1:0]) - 1);
  assign aligned = offset_i & ~size_mask;

  // Bytes covered by the whole burst
  assign span = SPAN_W'({1'b0, len_i} + 9'd1) << size_i[1:0];
  assign incr_end = SPAN_W'(aligned) + span;

  assign wrap_len_ok = (len_i == 8'd1) || (len_i == 8'd3) || (len_i == 8'd7) || (len_i == 8'd15);

  assign incr_ok = (burst_i == BURST_INCR) && (incr_end <= SPAN_W'(LINE_BYTES));
  assign wrap_ok = (burst_i == BURST_WRAP) && wrap_len_ok && ((offset_i & size_mask) == '0)
      && (span <= SPAN_W'(LINE_BYTES));

  assign legal_o = size_ok && (incr_ok || wrap_ok);

endmodule
