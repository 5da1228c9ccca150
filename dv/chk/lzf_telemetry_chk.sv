// Checker bound to lzf_telemetry: interrupt causes, counters, logs and totals
module lzf_telemetry_chk
  import lzf_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                reg_tel_write_i,
    input logic         [APB_ADDR_W-1:2]       reg_tel_addr_i,
    input logic         [     IRQ_W-1:0]       reg_tel_wdata_i,
    input logic         [     IRQ_W-1:0]       reg_tel_wmask_i,
    input logic                                wl_map_change_i,
    input rd_event_t                           rd_tel_event_i,
    input logic                                pv_fill_fail_i,
    input logic                                pv_write_fail_i,
    input job_result_t                         pv_job_result_i,
    input resid_event_t                        pv_resid_event_i,
    input line_event_t                         scrub_tel_uncorr_i,
    input logic                                scrub_tel_migrate_done_i,
    input logic                                irq_o,
    input logic         [     IRQ_W-1:0]       irq_status_q,
    input logic         [     IRQ_W-1:0]       irq_enable_q,
    input logic         [           3:0][31:0] counter_q,
    input logic         [           1:0][31:0] total_q,
    input logic                                log_drop_s0,
    input line_event_t                         patrol_q,
    input logic                                arb_tel_lend_i,
    input logic                                lend_q,
    input logic         [          31:0]       pause_count_q
);

  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_set;

  always_comb begin
    irq_clear = '0;
    if (reg_tel_write_i && (reg_tel_addr_i == RA_IRQ_STATUS)) begin
      irq_clear = reg_tel_wdata_i & reg_tel_wmask_i;
    end
    irq_set = '0;
    irq_set[IRQ_MAP_CHANGE] = wl_map_change_i;
    irq_set[IRQ_UNCORR_READ] = rd_tel_event_i.valid &&
        ((rd_tel_event_i.odd_status == HALF_UNCORR) || (rd_tel_event_i.even_status == HALF_UNCORR));
    irq_set[IRQ_FILL_FAIL] = pv_fill_fail_i;
    irq_set[IRQ_RETIRE] = pv_job_result_i.valid && (pv_job_result_i.spares != '0);
    irq_set[IRQ_WRITE_FAIL] = pv_write_fail_i;
    irq_set[IRQ_LOG_OVERFLOW] = log_drop_s0;
    irq_set[IRQ_SCRUB_UNCORR] = scrub_tel_uncorr_i.valid;
    irq_set[IRQ_MIGRATE_DONE] = scrub_tel_migrate_done_i;
    irq_set[IRQ_RESIDUAL] = pv_resid_event_i.valid;
  end

  // PAUSE_COUNT adds one per lent read, a cycle after it, and sticks at all ones
  a_lend_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (lend_q == $past(
      arb_tel_lend_i
  )))
  else $error("registered lend differs from the lent reads");

  a_pause_count :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (pause_count_q == (($past(
      lend_q
  ) && !(&$past(
      pause_count_q
  ))) ? $past(
      pause_count_q
  ) + 1 : $past(
      pause_count_q
  ))))
  else $error("PAUSE_COUNT differs from the lent reads");

  a_pause_count_reset :
  assert property (@(posedge clk) $rose(rst_n) |-> (pause_count_q == '0))
  else $error("PAUSE_COUNT differs from its reset value");

  a_status_reset :
  assert property (@(posedge clk) $rose(
      rst_n
  ) |-> (irq_status_q == '0) && (irq_enable_q == '0) && !irq_o && (counter_q == '0) &&
      (total_q == '0))
  else $error("interrupt, counter or total state differs from its reset values");

  // Interrupt causes are sticky and write-one-to-clear, and a new event wins over a clear
  a_irq_status_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> (irq_status_q == (($past(
      irq_status_q
  ) & ~$past(
      irq_clear
  )) | $past(
      irq_set
  ))))
  else $error("IRQ_STATUS did not follow set and write-one-to-clear");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq_o == |(irq_status_q & irq_enable_q))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq_o))
  else $error("irq unknown");

  // Counters and totals only count up
  for (genvar i = 0; i < 4; i++) begin : g_counter
    a_counter_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> (counter_q[i] >= $past(
        counter_q[i]
    )))
    else $error("error counter %0d went down", i);
  end

  for (genvar i = 0; i < 2; i++) begin : g_total
    a_total_monotonic :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        rst_n
    ) |-> (total_q[i] >= $past(
        total_q[i]
    )))
    else $error("residual total %0d went down", i);
  end

  // One patrol address waits at most, and a second one never arrives while it waits
  a_patrol_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      (patrol_q.valid && rd_tel_event_i.valid) |-> !scrub_tel_uncorr_i.valid)
  else $error("patrol log address lost behind a waiting one");

endmodule
