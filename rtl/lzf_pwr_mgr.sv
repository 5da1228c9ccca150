// Power manager: clock enables of the unit groups, light sleep and macro power-down.
//
// Each gated group gets a clock enable that is high while the group has work,
// computed from the same-cycle requests toward it and its idle outputs, and
// held one cycle longer so that its last updates land. With SLEEP_EN set we
// count quiet cycles and, after SLEEP_IDLE of them, close the host port and
// enter light sleep, or power-down with PD_EN. A request, a due patrol or a
// cleared SLEEP_EN wakes the block, after the macro's power-up time if it was down.
// The macro port gets commands only while we report the macro usable, which is
// from the power-up time and mac_ready after a reset or a power-down. With two
// banks both are powered down together, and both ready bits must be high in the
// same cycle.
module lzf_pwr_mgr
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg_i,

    // Requests from the host, before the sleep mask
    input logic s_axi_arvalid_i,
    input logic s_axi_awvalid_i,
    input logic s_axi_wvalid_i,

    // Unit status
    input logic   rd_idle_i,
    input logic   wr_idle_i,
    input logic   lb_empty_i,
    input logic   arb_idle_i,
    input logic   mp_idle_i,
    input logic   dec_idle_i,
    input logic   pv_idle_i,
    input logic   cs_idle_i,
    input units_t cur_req_units_i,
    input units_t cur_grant_units_i,
    input logic   scrub_pwr_idle_i,
    input logic   scrub_pwr_due_i,

    // Work arriving at the gated groups
    input logic arb_mp_sense_valid_i,
    input logic pv_mp_sense_valid_i,
    input logic cs_mp_pulse_valid_i,
    input logic mp_sense_valid_i,
    input logic arb_pv_job_valid_i,

    // Clock enables of the gated groups
    output logic pwr_front_clk_en_o,
    output logic pwr_port_clk_en_o,
    output logic pwr_dec_clk_en_o,
    output logic pwr_job_clk_en_o,

    // Host port and macro
    output logic pwr_host_open_o,
    output logic pwr_mp_usable_o,
    input logic [BANKS-1:0] mac_ready_i,
    output logic [BANKS-1:0] mac_power_down
);

  localparam int unsigned WARM_W = 2;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_FRONT = 0;
  localparam int unsigned GROUP_PORT = 1;
  localparam int unsigned GROUP_DEC = 2;
  localparam int unsigned GROUP_JOB = 3;

  typedef enum logic [1:0] {
    PWR_RUN   = 2'd0,
    PWR_SLEEP = 2'd1,
    PWR_DOWN  = 2'd2,
    PWR_WAKE  = 2'd3
  } pwr_state_e;

  typedef logic [15:0] idle_count_t;
  typedef logic [7:0] pwrup_count_t;
  typedef logic [WARM_W-1:0] warm_t;

  pwr_state_e state_q;
  pwr_state_e state_d;
  idle_count_t idle_count_q;
  pwrup_count_t pwrup_count_q;
  warm_t warm_q;
  logic [GROUPS-1:0] work_q;
  logic power_down_q;
  logic usable_q;

  // Quiet block and wake-up
  logic host_open_s0;
  logic host_request_s0;
  logic quiet_s0;
  logic quiet_cycle_s0;
  logic wake_s0;
  logic enter_s0;
  logic pwrup_done_s0;
  idle_count_t idle_count_d;

  assign host_open_s0 = (state_q == PWR_RUN);
  assign host_request_s0 = s_axi_arvalid_i | s_axi_awvalid_i;
  assign quiet_s0 = rd_idle_i & wr_idle_i & lb_empty_i & arb_idle_i & mp_idle_i & dec_idle_i &
      pv_idle_i & cs_idle_i & (cur_req_units_i == '0) & (cur_grant_units_i == '0) &
      scrub_pwr_idle_i;
  assign quiet_cycle_s0 = cfg_i.sleep_en & quiet_s0 & !host_request_s0 & !scrub_pwr_due_i;
  assign wake_s0 = host_request_s0 | scrub_pwr_due_i | !cfg_i.sleep_en;

  // The count stops at SLEEP_IDLE, so it is still in idle
  always_comb begin
    idle_count_d = '0;
    if (quiet_cycle_s0 && (state_q == PWR_RUN)) begin
      idle_count_d = (idle_count_q >= cfg_i.sleep_idle) ? idle_count_q : idle_count_q + 1'b1;
    end
  end

  assign enter_s0 = quiet_cycle_s0 && (idle_count_d >= cfg_i.sleep_idle);

  lzf_reg #(
      .T(idle_count_t)
  ) u_idle_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (idle_count_d != idle_count_q),
      .d    (idle_count_d),
      .q    (idle_count_q)
  );

  // Power-up wait, counted from the first cycle with mac_power_down low after a
  // reset or a power-down, until the macro is usable
  logic pwrup_wait_s0;

  assign pwrup_wait_s0 = !usable_q && !power_down_q;
  assign pwrup_done_s0 = (pwrup_count_q >= cfg_i.timing.t_pwrup);

  lzf_reg #(
      .T(pwrup_count_t)
  ) u_pwrup_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pwrup_wait_s0 ? !pwrup_done_s0 : (pwrup_count_q != '0)),
      .d    (pwrup_wait_s0 ? pwrup_count_q + 1'b1 : '0),
      .q    (pwrup_count_q)
  );

  // Power state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PWR_RUN: begin
        if (enter_s0) begin
          state_d = cfg_i.pd_en ? PWR_DOWN : PWR_SLEEP;
        end
      end
      PWR_SLEEP: begin
        if (wake_s0) begin
          state_d = PWR_RUN;
        end else if (cfg_i.pd_en) begin
          state_d = PWR_DOWN;
        end
      end
      PWR_DOWN: begin
        if (wake_s0 || !cfg_i.pd_en) begin
          state_d = PWR_WAKE;
        end
      end
      PWR_WAKE: begin
        if (pwrup_done_s0 && (&mac_ready_i)) begin
          state_d = PWR_RUN;
        end
      end
      default: state_d = PWR_RUN;
    endcase
  end

  lzf_reg #(
      .T(pwr_state_e),
      .RESET_VALUE(PWR_RUN)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (state_d != state_q),
      .d    (state_d),
      .q    (state_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_power_down (
      .clk  (clk),
      .rst_n(rst_n),
      .en   ((state_d == PWR_DOWN) != power_down_q),
      .d    (state_d == PWR_DOWN),
      .q    (power_down_q)
  );

  assign mac_power_down  = {BANKS{power_down_q}};
  assign pwr_host_open_o = host_open_s0;

  // Macro usable. It falls as power-down starts and rises with the move from
  // wake-up to Run, or in Run or light sleep once the wait after a reset is over.
  logic usable_d;

  assign usable_d = (state_d != PWR_DOWN) && (state_d != PWR_WAKE)
      && (usable_q || (pwrup_done_s0 && (&mac_ready_i)));

  lzf_reg #(
      .T(logic)
  ) u_usable (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (usable_d != usable_q),
      .d    (usable_d),
      .q    (usable_q)
  );

  assign pwr_mp_usable_o = usable_q;

  // Every gate stays open for the first cycles after reset, so that the
  // units' own start-up flops are set before any gate closes.
  lzf_reg #(
      .T(warm_t)
  ) u_warm (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (warm_q != '1),
      .d    (warm_q + 1'b1),
      .q    (warm_q)
  );

  // Work of each gated group in this cycle
  logic [GROUPS-1:0] work_s0;
  logic [GROUPS-1:0] clk_en_s0;

  assign work_s0[GROUP_FRONT] = (host_open_s0 & (host_request_s0 | s_axi_wvalid_i)) | !rd_idle_i |
      !wr_idle_i | !lb_empty_i;
  assign work_s0[GROUP_PORT] = arb_mp_sense_valid_i | pv_mp_sense_valid_i | cs_mp_pulse_valid_i |
      !mp_idle_i;
  assign work_s0[GROUP_DEC] = mp_sense_valid_i | !dec_idle_i;
  assign work_s0[GROUP_JOB] = arb_pv_job_valid_i | !pv_idle_i | !cs_idle_i |
      (cur_req_units_i != '0) | (cur_grant_units_i != '0);

  lzf_reg #(
      .T(logic [GROUPS-1:0])
  ) u_work (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (work_s0 != work_q),
      .d    (work_s0),
      .q    (work_q)
  );

  // One more edge after the work ends, for updates that land as the idle flag rises
  assign clk_en_s0 = work_s0 | work_q | {GROUPS{warm_q != '1}};

  assign pwr_front_clk_en_o = clk_en_s0[GROUP_FRONT];
  assign pwr_port_clk_en_o = clk_en_s0[GROUP_PORT];
  assign pwr_dec_clk_en_o = clk_en_s0[GROUP_DEC];
  assign pwr_job_clk_en_o = clk_en_s0[GROUP_JOB];

endmodule
