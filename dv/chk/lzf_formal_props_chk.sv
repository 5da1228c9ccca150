// Simulation copies of the formal properties that no unit checker holds yet
module lzf_formal_props_chk
  import lzf_pkg::*;
#(
    // Longest stretch without a pulse offered or running, once a phase holds a grant: the grant
    // division and the split cycle take QUIET_BASE, and the build of the first group one scan step
    // per busy chunk of the phase mask. A full mask gives 11 + 19 = 30.
    parameter int unsigned QUIET_BASE = 11,
    parameter int unsigned CHUNK = 16
) (
    input logic       clk,
    input logic       rst_n,
    input logic       phase_valid_i,
    input cell_mask_t phase_mask_i,
    input logic       cs_pv_phase_done_o,
    input logic       pulse_valid_i,
    input logic       mp_cs_pulse_ready_i,
    input logic       mp_cs_pulse_done_i,
    input units_t     cur_grant_units
);

  localparam int unsigned CHUNKS = (CELLS + CHUNK - 1) / CHUNK;
  localparam int unsigned QUIET_MAX = QUIET_BASE + CHUNKS;

  function automatic int unsigned busy_chunks(cell_mask_t mask);
    int unsigned count;
    logic busy;
    count = 0;
    for (int c = 0; c < CHUNKS; c++) begin
      busy = 1'b0;
      for (int b = c * CHUNK; b < (c + 1) * CHUNK && b < CELLS; b++) begin
        busy |= mask[b];
      end
      count += busy;
    end
    return count;
  endfunction

  // Phase and pulse tracking
  logic phase_active;
  logic granted;
  logic in_flight;
  int unsigned quiet;
  int unsigned quiet_limit;
  logic accept;
  logic busy_port;

  assign accept = pulse_valid_i && mp_cs_pulse_ready_i;
  assign busy_port = pulse_valid_i || in_flight;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_active <= 1'b0;
      granted <= 1'b0;
      in_flight <= 1'b0;
      quiet <= 0;
      quiet_limit <= QUIET_MAX;
    end else begin
      if (phase_valid_i) begin
        phase_active <= 1'b1;
        granted <= 1'b0;
        quiet_limit <= QUIET_BASE + busy_chunks(phase_mask_i);
      end else if (cs_pv_phase_done_o) begin
        phase_active <= 1'b0;
        granted <= 1'b0;
      end else if (phase_active && cur_grant_units != '0) begin
        granted <= 1'b1;
      end

      if (accept) begin
        in_flight <= 1'b1;
      end else if (mp_cs_pulse_done_i) begin
        in_flight <= 1'b0;
      end

      if (phase_valid_i || cs_pv_phase_done_o || busy_port || !phase_active
          || !(granted || cur_grant_units != '0)) begin
        quiet <= 0;
      end else if (quiet <= QUIET_MAX) begin
        quiet <= quiet + 1;
      end
    end
  end

  // Progress once granted
  a_cur_progress :
  assert property (@(posedge clk) disable iff (!rst_n) quiet <= quiet_limit)
  else $error("cur: %0d cycles with a grant and no pulse, limit %0d", $sampled(quiet),
      $sampled(quiet_limit));

endmodule
