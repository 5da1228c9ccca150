// Line offset and byte lanes of one beat of a legal INCR or WRAP burst
module lzf_axi_beat
  import lzf_pkg::*;
(
    input  logic [LINE_OFFSET_W-1:0] start_i,
    input  logic [LINE_OFFSET_W-1:0] len_i,
    input  logic [              1:0] size_i,
    input  logic [              1:0] burst_i,
    input  logic [LINE_OFFSET_W-1:0] beat_i,
    output logic [LINE_OFFSET_W-1:0] offset_o,
    output logic [   BEAT_BYTES-1:0] lanes_o
);

  localparam logic [1:0] BURST_WRAP = 2'b10;

  logic [LINE_OFFSET_W-1:0] size_mask;
  logic [LINE_OFFSET_W-1:0] aligned;
  logic [LINE_OFFSET_W-1:0] step;
  logic [LINE_OFFSET_W-1:0] wrap_mask;
  logic [LINE_OFFSET_W-1:0] incr_offset;
  logic [LINE_OFFSET_W-1:0] wrap_offset;
  logic [BEAT_W-1:0] lane_low;
  logic [BEAT_W-1:0] lane_high;

  assign size_mask = LINE_OFFSET_W'((1 << size_i) - 1);
  assign aligned = start_i & ~size_mask;
  assign step = beat_i << size_i;

  // Only the first beat of an INCR may be unaligned
  assign incr_offset = (beat_i == '0) ? start_i : aligned + step;

  // A legal WRAP has len+1 a power of two, so len shifted by the size is the wrap mask
  assign wrap_mask = (len_i << size_i) | size_mask;
  assign wrap_offset = (start_i & ~wrap_mask) | ((start_i + step) & wrap_mask);

  assign offset_o = (burst_i == BURST_WRAP) ? wrap_offset : incr_offset;

  // Lanes from the address up to the end of the sized transfer
  assign lane_low = offset_o[BEAT_W-1:0];
  assign lane_high = offset_o[BEAT_W-1:0] | size_mask[BEAT_W-1:0];

  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      lanes_o[lane] = (BEAT_W'(lane) >= lane_low) && (BEAT_W'(lane) <= lane_high);
    end
  end

endmodule
