// Checker bound to lzf_pwr_mgr: sleep entry, wake-up, power-up time and the free-clock activity count
module lzf_pwr_mgr_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_i,
    input logic s_axi_arvalid_i,
    input logic s_axi_awvalid_i,
    input logic quiet_s0,
    input logic scrub_pwr_due_i,
    input logic pwr_host_open_o,
    input logic pwr_mp_usable_o,
    input logic [BANKS-1:0] mac_ready_i,
    input logic [BANKS-1:0] mac_power_down,
    input logic arb_mp_sense_valid_i,
    input logic pv_mp_sense_valid_i,
    input logic cs_mp_pulse_valid_i,
    input logic arb_pv_job_valid_i,
    input logic mp_sense_valid_i,
    input logic pwr_port_clk_en_o,
    input logic pwr_dec_clk_en_o,
    input logic pwr_job_clk_en_o
);

  // The first sampled edge can precede any reset edge in a run from a random start
  bit first_edge_seen_q = 1'b0;

  always @(posedge clk) first_edge_seen_q <= 1'b1;

  // Every bank is powered down and up together, also in reset
  logic power_down;

  assign power_down = mac_power_down[0];

  a_power_down_equal :
  assert property (@(posedge clk) first_edge_seen_q |-> mac_power_down == '0 || mac_power_down == '1)
  else $error("power-down bits of the banks differ");

  // The host port closes only on a quiet block
  a_close_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      pwr_host_open_o
  ) |-> $past(
      quiet_s0 && cfg_i.sleep_en
  ))
  else $error("host port closed on a block that was not quiet");

  // A request, a due patrol or a cleared SLEEP_EN leaves light sleep in the next cycle
  a_wake_from_sleep :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!pwr_host_open_o && !power_down && pwr_mp_usable_o &&
       (s_axi_arvalid_i || s_axi_awvalid_i || scrub_pwr_due_i || !cfg_i.sleep_en)) |=>
      pwr_host_open_o)
  else $error("light sleep not left on a wake-up condition");

  // Powered down only while asleep, and never usable while down
  a_down_asleep :
  assert property (@(posedge clk) disable iff (!rst_n)
      power_down |-> (!pwr_host_open_o && !pwr_mp_usable_o))
  else $error("macro powered down while the block is awake");

  // Work toward a gated group opens its clock in the same cycle
  a_port_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_mp_sense_valid_i || pv_mp_sense_valid_i || cs_mp_pulse_valid_i) |-> pwr_port_clk_en_o)
  else $error("command toward the macro port with its clock gated");

  a_dec_clock :
  assert property (@(posedge clk) disable iff (!rst_n) mp_sense_valid_i |-> pwr_dec_clk_en_o)
  else $error("sense result toward the decoder with its clock gated");

  a_job_clock :
  assert property (@(posedge clk) disable iff (!rst_n) arb_pv_job_valid_i |-> pwr_job_clk_en_o)
  else $error("job grant toward the sequencer with its clock gated");

  // Cycles since reset or since mac_power_down was last high, saturating. It is
  // zero in the first cycle with power-down low.
  localparam int unsigned SINCE_W = 10;

  logic [SINCE_W-1:0] since_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_up_q <= '0;
    end else if (power_down) begin
      since_up_q <= '0;
    end else if (since_up_q != '1) begin
      since_up_q <= since_up_q + 1'b1;
    end
  end

  // The macro becomes usable no earlier than T_PWRUP cycles after reset or after
  // power-down falls, and only after a cycle with every bank's mac_ready high, also
  // when the macro raises mac_ready before the wait is over
  a_usable_after_pwrup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pwr_mp_usable_o
  ) |-> (since_up_q > SINCE_W'(cfg_i.timing.t_pwrup)) && $past(
      &mac_ready_i
  ))
  else $error("macro usable before T_PWRUP cycles and mac_ready");

  a_usable_stays :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(pwr_mp_usable_o) |-> power_down)
  else $error("macro usable fell without a power-down");

  // Activity count: every flop bit of this controller counts on each free-clock edge
  string path;
  string prefix;
  int unsigned seen_generation = 0;
  longint unsigned bits = 0;

  initial begin
    int dots;
    path   = $sformatf("%m");
    dots   = 0;
    prefix = "";
    for (int k = path.len() - 1; k >= 0; k--) begin
      if (path[k] == ".") begin
        dots++;
        if (dots == 2) begin
          prefix = path.substr(0, k);
          break;
        end
      end
    end
    lzf_act_pkg::declare_ticker(prefix);
  end

  always @(posedge clk) begin
    if (lzf_act_pkg::counting && rst_n) begin
      if (seen_generation != lzf_act_pkg::generation) begin
        seen_generation = lzf_act_pkg::generation;
        bits = lzf_act_pkg::prefix_bits(prefix);
      end
      lzf_act_pkg::tick(bits);
    end
  end

endmodule
