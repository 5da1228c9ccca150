// Error counters, error-address and residual logs, interrupt causes and irq.
//
// Events from the read front end, the sequencer, the wear leveler and the
// patrol count into saturating counters, push line addresses into the error
// log and residual entries into the residual log, and set the sticky causes of
// IRQ_STATUS. The register file reaches our registers through a narrow side
// door that answers in the access cycle, so none of them takes a wait state.
module lzf_telemetry
  import lzf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Side door from the register file
    input  logic                  reg_tel_read_i,
    input  logic                  reg_tel_write_i,
    input  logic [APB_ADDR_W-1:2] reg_tel_addr_i,
    input  logic [     IRQ_W-1:0] reg_tel_wdata_i,
    input  logic [     IRQ_W-1:0] reg_tel_wmask_i,
    output logic [APB_DATA_W-1:0] tel_reg_rdata_o,
    output logic                  tel_reg_hit_o,
    output logic                  tel_reg_read_only_o,

    // Events
    input logic         wl_map_change_i,
    input rd_event_t    rd_tel_event_i,
    input logic         pv_fill_fail_i,
    input logic         pv_write_fail_i,
    input job_result_t  pv_job_result_i,
    input resid_event_t pv_resid_event_i,
    input line_event_t  scrub_tel_uncorr_i,
    input logic         scrub_tel_migrate_done_i,
    input logic         arb_tel_lend_i,

    output logic irq_o
);

  localparam int unsigned LOG_DEPTH = 8;
  localparam int unsigned LOG_PTR_W = 3;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned ERROR_COUNTERS = 4;
  localparam int unsigned COUNT_CORR_ODD = 0;
  localparam int unsigned COUNT_CORR_EVEN = 1;
  localparam int unsigned COUNT_UNCORR_ODD = 2;
  localparam int unsigned COUNT_UNCORR_EVEN = 3;
  localparam int unsigned RESID_FIELD_W = 4;
  localparam int unsigned RESID_TOTALS = 2;
  localparam int unsigned TOTAL_ODD = 0;
  localparam int unsigned TOTAL_EVEN = 1;

  typedef logic [APB_DATA_W-1:0] word_t;
  typedef logic [COUNTER_W-1:0] counter_t;
  typedef logic [AXI_ADDR_W-1:0] log_addr_t;
  typedef logic [IRQ_W-1:0] irq_vec_t;
  typedef logic [LOG_PTR_W:0] log_count_t;

  // RESID_POP layout, most significant field first
  typedef struct packed {
    logic [RESID_FIELD_W-1:0] even;
    logic [RESID_FIELD_W-1:0] odd;
    flags_t                   flips;
    logic                     reserved;
    la_t                      la;
  } resid_entry_t;

  function automatic logic [RESID_FIELD_W-1:0] resid_field(logic [RESID_W-1:0] count);
    return (count > RESID_W'({RESID_FIELD_W{1'b1}})) ? '1 : count[RESID_FIELD_W-1:0];
  endfunction

  // Address decode
  logic hit_irq_status;
  logic hit_irq_enable;
  logic hit_counter;
  logic hit_log_status;
  logic hit_log_pop;
  logic hit_resid_status;
  logic hit_resid_pop;
  logic hit_resid_total;
  logic hit_pause_count;
  logic [1:0] counter_index;
  logic total_index;

  assign hit_irq_status = (reg_tel_addr_i == RA_IRQ_STATUS);
  assign hit_irq_enable = (reg_tel_addr_i == RA_IRQ_ENABLE);
  assign hit_counter = (reg_tel_addr_i >= RA_CNT_CORR_ODD) &&
      (reg_tel_addr_i <= RA_CNT_UNCORR_EVEN);
  assign hit_log_status = (reg_tel_addr_i == RA_LOG_STATUS);
  assign hit_log_pop = (reg_tel_addr_i == RA_LOG_POP);
  assign hit_resid_status = (reg_tel_addr_i == RA_RESID_STATUS);
  assign hit_resid_pop = (reg_tel_addr_i == RA_RESID_POP);
  assign hit_resid_total = (reg_tel_addr_i == RA_RESID_TOTAL_ODD) ||
      (reg_tel_addr_i == RA_RESID_TOTAL_EVEN);
  assign hit_pause_count = (reg_tel_addr_i == RA_PAUSE_COUNT);

  // The counter block is aligned to its size, so low address bits index it
  assign counter_index = reg_tel_addr_i[3:2];
  assign total_index = (reg_tel_addr_i == RA_RESID_TOTAL_EVEN);

  assign tel_reg_hit_o = hit_irq_status | hit_irq_enable | hit_counter | hit_log_status |
      hit_log_pop | hit_resid_status | hit_resid_pop | hit_resid_total | hit_pause_count;
  assign tel_reg_read_only_o = tel_reg_hit_o & !(hit_irq_status | hit_irq_enable);

  // Read events
  logic event_uncorr_s0;

  assign event_uncorr_s0 = rd_tel_event_i.valid &&
      ((rd_tel_event_i.odd_status == HALF_UNCORR) || (rd_tel_event_i.even_status == HALF_UNCORR));

  // Error counters, saturating, in the order of their addresses
  counter_t [ERROR_COUNTERS-1:0] counter_q;
  logic [ERROR_COUNTERS-1:0] count_s0;

  assign count_s0[COUNT_CORR_ODD] = rd_tel_event_i.valid &&
      (rd_tel_event_i.odd_status == HALF_CORR);
  assign count_s0[COUNT_CORR_EVEN] = rd_tel_event_i.valid &&
      (rd_tel_event_i.even_status == HALF_CORR);
  assign count_s0[COUNT_UNCORR_ODD] = rd_tel_event_i.valid &&
      (rd_tel_event_i.odd_status == HALF_UNCORR);
  assign count_s0[COUNT_UNCORR_EVEN] = rd_tel_event_i.valid &&
      (rd_tel_event_i.even_status == HALF_UNCORR);

  for (genvar index = 0; index < ERROR_COUNTERS; index++) begin : g_counter
    lzf_reg #(
        .T(counter_t)
    ) u_counter (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (count_s0[index] && !(&counter_q[index])),
        .d    (counter_q[index] + 1'b1),
        .q    (counter_q[index])
    );
  end

  // Patrol address waiting for a cycle without a host push
  line_event_t patrol_q;
  line_event_t patrol_s0;
  line_event_t patrol_d;
  logic patrol_push_s0;

  assign patrol_s0 = patrol_q.valid ? patrol_q : scrub_tel_uncorr_i;
  assign patrol_push_s0 = patrol_s0.valid & !event_uncorr_s0;

  always_comb begin
    patrol_d = patrol_s0;
    if (patrol_push_s0) begin
      patrol_d = patrol_q.valid ? scrub_tel_uncorr_i : '0;
    end
  end

  lzf_reg #(
      .T(line_event_t)
  ) u_patrol (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (patrol_q.valid | scrub_tel_uncorr_i.valid),
      .d    (patrol_d),
      .q    (patrol_q)
  );

  // Error-address log, line base addresses
  logic log_push_valid;
  logic log_push_ready;
  logic log_pop_valid;
  logic log_pop_ready;
  log_addr_t log_push_addr;
  log_addr_t log_pop_addr;
  log_count_t log_count;
  logic log_overflow_q;

  assign log_push_valid = event_uncorr_s0 | patrol_push_s0;
  assign log_push_addr = event_uncorr_s0 ?
      {rd_tel_event_i.addr[AXI_ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)} :
      {patrol_s0.la, LINE_OFFSET_W'(0)};
  assign log_pop_ready = reg_tel_read_i & hit_log_pop;

  lzf_fifo #(
      .T    (log_addr_t),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(log_push_valid),
      .push_ready(log_push_ready),
      .push_data (log_push_addr),
      .pop_valid (log_pop_valid),
      .pop_ready (log_pop_ready),
      .pop_data  (log_pop_addr),
      .count     (log_count)
  );

  // Overflow stays set until the pop that empties the log
  logic log_drop_s0;
  logic log_drained_s0;

  assign log_drop_s0 = log_push_valid & !log_push_ready;
  assign log_drained_s0 = log_pop_ready & log_pop_valid & !log_push_valid &
      (log_count == log_count_t'(1));

  lzf_reg #(
      .T(logic)
  ) u_log_overflow (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (log_drop_s0 | log_drained_s0),
      .d    (log_drop_s0),
      .q    (log_overflow_q)
  );

  // Residual log
  resid_entry_t resid_push_entry;
  resid_entry_t resid_pop_entry;
  logic resid_push_ready;
  logic resid_pop_valid;
  logic resid_pop_ready;
  log_count_t resid_count;
  logic resid_overflow_q;

  assign resid_push_entry = '{
          even: resid_field(pv_resid_event_i.even_count),
          odd: resid_field(pv_resid_event_i.odd_count),
          flips: pv_resid_event_i.flips,
          reserved: 1'b0,
          la: pv_resid_event_i.la
      };
  assign resid_pop_ready = reg_tel_read_i & hit_resid_pop;

  lzf_fifo #(
      .T    (resid_entry_t),
      .DEPTH(LOG_DEPTH)
  ) u_resid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pv_resid_event_i.valid),
      .push_ready(resid_push_ready),
      .push_data (resid_push_entry),
      .pop_valid (resid_pop_valid),
      .pop_ready (resid_pop_ready),
      .pop_data  (resid_pop_entry),
      .count     (resid_count)
  );

  logic resid_drop_s0;
  logic resid_drained_s0;

  assign resid_drop_s0 = pv_resid_event_i.valid & !resid_push_ready;
  assign resid_drained_s0 = resid_pop_ready & resid_pop_valid & !pv_resid_event_i.valid &
      (resid_count == log_count_t'(1));

  lzf_reg #(
      .T(logic)
  ) u_resid_overflow (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (resid_drop_s0 | resid_drained_s0),
      .d    (resid_drop_s0),
      .q    (resid_overflow_q)
  );

  // Residual totals, saturating
  counter_t [RESID_TOTALS-1:0] total_q;
  logic [RESID_TOTALS-1:0][RESID_W-1:0] total_add;
  logic [RESID_TOTALS-1:0][COUNTER_W:0] total_sum;

  assign total_add[TOTAL_ODD]  = pv_resid_event_i.odd_count;
  assign total_add[TOTAL_EVEN] = pv_resid_event_i.even_count;

  // The count arrives late from the job, so only the low bits take it through an
  // adder, and the high bits pick between their value and its increment, which
  // is worked out from the flop.
  localparam int unsigned TOTAL_HIGH_W = COUNTER_W - RESID_W;

  typedef logic [RESID_W:0] total_low_t;
  typedef logic [TOTAL_HIGH_W:0] total_high_t;

  for (genvar index = 0; index < RESID_TOTALS; index++) begin : g_total
    total_low_t  low_sum;
    total_high_t high_plain;
    total_high_t high_carry;

    assign low_sum = {1'b0, total_q[index][RESID_W-1:0]} + {1'b0, total_add[index]};
    assign high_plain = {1'b0, total_q[index][COUNTER_W-1:RESID_W]};
    assign high_carry = high_plain + 1'b1;
    assign total_sum[index] = {low_sum[RESID_W] ? high_carry : high_plain, low_sum[RESID_W-1:0]};

    lzf_reg #(
        .T(counter_t)
    ) u_total (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (pv_resid_event_i.valid && (total_add[index] != '0) && !(&total_q[index])),
        .d    (total_sum[index][COUNTER_W] ? '1 : total_sum[index][COUNTER_W-1:0]),
        .q    (total_q[index])
    );
  end

  // Reads lent by line jobs, saturating
  // The lend decision settles late, behind the AR checks, so it is registered and
  // counted a cycle later.
  logic lend_q;
  counter_t pause_count_q;

  lzf_reg #(
      .T(logic)
  ) u_lend (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_tel_lend_i || lend_q),
      .d    (arb_tel_lend_i),
      .q    (lend_q)
  );

  lzf_reg #(
      .T(counter_t)
  ) u_pause_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (lend_q && !(&pause_count_q)),
      .d    (pause_count_q + 1'b1),
      .q    (pause_count_q)
  );

  // Interrupt causes; a new event wins over a clear in the same cycle
  irq_vec_t irq_status_q;
  irq_vec_t irq_enable_q;
  irq_vec_t irq_set_s0;
  irq_vec_t irq_clear_s0;
  irq_vec_t irq_status_d;
  irq_vec_t irq_enable_d;
  logic irq_status_en;
  logic irq_enable_en;
  logic irq_q;

  always_comb begin
    irq_set_s0 = '0;
    irq_set_s0[IRQ_MAP_CHANGE] = wl_map_change_i;
    irq_set_s0[IRQ_UNCORR_READ] = event_uncorr_s0;
    irq_set_s0[IRQ_FILL_FAIL] = pv_fill_fail_i;
    irq_set_s0[IRQ_RETIRE] = pv_job_result_i.valid && (pv_job_result_i.spares != '0);
    irq_set_s0[IRQ_WRITE_FAIL] = pv_write_fail_i;
    irq_set_s0[IRQ_LOG_OVERFLOW] = log_drop_s0;
    irq_set_s0[IRQ_SCRUB_UNCORR] = scrub_tel_uncorr_i.valid;
    irq_set_s0[IRQ_MIGRATE_DONE] = scrub_tel_migrate_done_i;
    irq_set_s0[IRQ_RESIDUAL] = pv_resid_event_i.valid;
  end

  assign irq_clear_s0 = (reg_tel_write_i & hit_irq_status) ? (reg_tel_wdata_i & reg_tel_wmask_i) :
      '0;
  assign irq_status_d = (irq_status_q & ~irq_clear_s0) | irq_set_s0;
  assign irq_status_en = |(irq_set_s0 | irq_clear_s0);

  lzf_reg #(
      .T(irq_vec_t)
  ) u_irq_status (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (irq_status_en),
      .d    (irq_status_d),
      .q    (irq_status_q)
  );

  assign irq_enable_en = reg_tel_write_i & hit_irq_enable;
  assign irq_enable_d = irq_enable_en ?
      ((reg_tel_wdata_i & reg_tel_wmask_i) | (irq_enable_q & ~reg_tel_wmask_i)) : irq_enable_q;

  lzf_reg #(
      .T(irq_vec_t)
  ) u_irq_enable (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (irq_enable_en),
      .d    (irq_enable_d),
      .q    (irq_enable_q)
  );

  // The line follows the registers in the cycle they change
  lzf_reg #(
      .T(logic)
  ) u_irq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (irq_status_en | irq_enable_en),
      .d    (|(irq_status_d & irq_enable_d)),
      .q    (irq_q)
  );

  assign irq_o = irq_q;

  // Read-back
  always_comb begin
    tel_reg_rdata_o = '0;
    unique case (1'b1)
      hit_irq_status: tel_reg_rdata_o = word_t'(irq_status_q);
      hit_irq_enable: tel_reg_rdata_o = word_t'(irq_enable_q);
      hit_counter: tel_reg_rdata_o = counter_q[counter_index];
      hit_log_status: tel_reg_rdata_o = word_t'({log_overflow_q, 4'd0, log_count});
      hit_log_pop: tel_reg_rdata_o = log_pop_valid ? word_t'(log_pop_addr) : '0;
      hit_resid_status: tel_reg_rdata_o = word_t'({resid_overflow_q, 4'd0, resid_count});
      hit_resid_pop: tel_reg_rdata_o = resid_pop_valid ? word_t'(resid_pop_entry) : '0;
      hit_resid_total: tel_reg_rdata_o = total_q[total_index];
      hit_pause_count: tel_reg_rdata_o = pause_count_q;
      default: tel_reg_rdata_o = '0;
    endcase
  end

  // Byte offsets, correction bit counts and most of the job result carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{
      rd_tel_event_i.addr[LINE_OFFSET_W-1:0],
      rd_tel_event_i.even_bits,
      pv_job_result_i.kind,
      pv_job_result_i.bank,
      pv_job_result_i.la,
      pv_job_result_i.slot,
      pv_job_result_i.programmed,
      pv_job_result_i.src_uncorr,
      pv_job_result_i.saved,
      pv_job_result_i.write_fail
  };

endmodule
