// Cover points of the parked read slots, bound to lzf_axi_rd_park
//
// With one bank no slot is parked and no bin is hit here.
module lzf_park_cov
  import lzf_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic        [RD_SLOTS-1:0] slot_parked_i,
    input la_t         [RD_SLOTS-1:0] slot_la_i,
    input line_event_t                arb_rd_hold_i,
    input logic                       full_fire_o
);

  typedef enum logic [1:0] {
    PARK_FROM_ENTRY   = 2'd0,
    PARK_LIMIT_REACHED = 2'd1,
    PARK_RESTORE_LINE = 2'd2
  } park_case_e;

  // Parked reads completed from the job's entry, the fourth read parked, and a parked read of the
  // running restore's line
  covergroup park_cg with function sample (park_case_e park_case);
    cp_case: coverpoint park_case {
      bins from_entry = {PARK_FROM_ENTRY};
      bins limit = {PARK_LIMIT_REACHED};
      bins restore_line = {PARK_RESTORE_LINE};
    }
  endgroup

  park_cg park_cov = new();

  logic [RD_SLOTS-1:0] restore_parked;
  logic [RD_SLOTS-1:0] restore_parked_q;
  logic                at_limit;
  logic                at_limit_q;

  always_comb begin
    for (int i = 0; i < RD_SLOTS; i++) begin
      restore_parked[i] = slot_parked_i[i] && arb_rd_hold_i.valid && (slot_la_i[i] == arb_rd_hold_i.la);
    end
  end
  assign at_limit = $countones(slot_parked_i) >= PARK_LIMIT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_parked_q <= '0;
      at_limit_q <= 1'b0;
    end else begin
      restore_parked_q <= restore_parked;
      at_limit_q <= at_limit;
      if (full_fire_o) park_cov.sample(PARK_FROM_ENTRY);
      if (at_limit && !at_limit_q) park_cov.sample(PARK_LIMIT_REACHED);
      if (|(restore_parked & ~restore_parked_q)) park_cov.sample(PARK_RESTORE_LINE);
    end
  end

endmodule
