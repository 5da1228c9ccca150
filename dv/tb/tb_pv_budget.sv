// Budget arbiter stand-in for one controller: grants 0 or a value in [min, previous request]
module tb_pv_budget
  import lzf_pkg::*;
#(
    parameter int unsigned SEED = 1
) (
    input  logic   clk,
    input  logic   rst_n,
    input  units_t req_units,
    input  units_t req_min,
    output units_t grant_units
);

  // Policies: full request, random value in range, the minimum
  localparam int POLICY_FULL = 0;
  localparam int POLICY_RANDOM = 1;
  localparam int POLICY_MIN = 2;

  int policy = POLICY_FULL;
  int grant_pct = 50;
  int grants = 0;
  int unsigned rng = SEED * 32'd747796405 + 32'd2891336453;

  function automatic int unsigned next_random();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  function automatic units_t pick(units_t request, units_t minimum);
    unique case (policy)
      POLICY_FULL: return request;
      POLICY_MIN:  return minimum;
      default:     return minimum + units_t'(next_random() % (int'(request) - int'(minimum) + 1));
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_units <= '0;
    end else if (req_units == '0) begin
      grant_units <= '0;
    end else if (grant_units == '0 && req_min <= req_units
                 && int'(next_random() % 100) < grant_pct) begin
      grant_units <= pick(req_units, req_min);
      grants++;
    end
  end

endmodule
