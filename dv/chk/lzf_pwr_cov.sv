// Cover points of the power states and what ends them, bound to lzf_pwr_mgr
module lzf_pwr_cov
  import lzf_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input cfg_t       cfg_i,
    input logic [1:0] state_q,
    input logic [1:0] state_d,
    input logic       s_axi_arvalid_i,
    input logic       s_axi_awvalid_i,
    input logic       scrub_pwr_due_i
);

  // Encodings of the power manager's state
  localparam logic [1:0] STATE_RUN = 2'd0;
  localparam logic [1:0] STATE_SLEEP = 2'd1;
  localparam logic [1:0] STATE_DOWN = 2'd2;

  typedef enum logic [2:0] {
    CAUSE_READ        = 3'd0,
    CAUSE_WRITE       = 3'd1,
    CAUSE_PATROL      = 3'd2,
    CAUSE_SLEEP_CLEAR = 3'd3,
    CAUSE_PD_CLEAR    = 3'd4
  } cause_e;

  covergroup wake_cg with function sample (logic [1:0] state, cause_e cause);
    cp_state: coverpoint state {
      bins sleep = {STATE_SLEEP};
      bins down = {STATE_DOWN};
    }
    cp_cause: coverpoint cause {
      bins read = {CAUSE_READ};
      bins write = {CAUSE_WRITE};
      bins patrol = {CAUSE_PATROL};
      bins sleep_clear = {CAUSE_SLEEP_CLEAR};
      bins pd_clear = {CAUSE_PD_CLEAR};
    }
    state_x_cause: cross cp_state, cp_cause;
  endgroup

  wake_cg wake_cov = new();

  // First cause in this order where several meet
  cause_e cause;
  always_comb begin
    if (s_axi_arvalid_i) cause = CAUSE_READ;
    else if (s_axi_awvalid_i) cause = CAUSE_WRITE;
    else if (scrub_pwr_due_i) cause = CAUSE_PATROL;
    else if (!cfg_i.sleep_en) cause = CAUSE_SLEEP_CLEAR;
    else cause = CAUSE_PD_CLEAR;
  end

  // A wake is a step out of light sleep or power-down other than sleep into power-down
  logic wake;
  assign wake = ((state_q == STATE_SLEEP) && (state_d == STATE_RUN))
      || ((state_q == STATE_DOWN) && (state_d != STATE_DOWN));

  always @(posedge clk) begin
    if (rst_n && wake) wake_cov.sample(state_q, cause);
  end

endmodule
