// Formal harness of the operation arbiter: lending at pause points and the job's hold of the macro
//
// The arbiter sees free reads, retries, program jobs and maintenance offers, a sequencer that
// shows free pause flags within the rules of its interface, and a macro port model that keeps the
// tSENSE and pulse-width spacing with mac_ready high. PAUSE_MAX, TSENSE_MAX and WIDTH_MAX bound
// PAUSE_READS, tSENSE and the job's pulse widths so that the bound of the command wait stays
// within the depth.
module lzf_op_arb_formal
  import lzf_pkg::*;
#(
    parameter int unsigned PAUSE_MAX  = 3,
    parameter int unsigned TSENSE_MAX = 4,
    parameter int unsigned WIDTH_MAX  = 3
) (
    input logic                          clk,
    input logic          [         63:0] constants_free,
    input rd_sense_req_t                 sense_free,
    input rd_sense_req_t                 retry_free,
    input lb_job_t                       lb_job_free,
    input logic                          lb_full_free,
    input logic          [MAP_SEQ_W-1:0] map_seq_free,
    input xlate_t                        xlate_free,
    input logic                          dec_ready_free,
    input logic                          done_free,
    input job_pause_t                    pause_free,
    input logic                          job_pulse_free,
    input job_grant_t                    maint_free,
    input logic                          maint_first_free,
    input logic                          rewrite_valid_free,
    input la_t                           rewrite_la_free
);

  localparam int unsigned WAIT_W = 6;

  typedef logic [WAIT_W-1:0] wait_t;

  // Configuration, free in the first cycle and constant after it
  typedef struct packed {
    logic                 host_en;
    logic                 map_sync;
    logic [MAP_SEQ_W-1:0] map_ack;
    logic [7:0]           read_run_limit;
    logic [7:0]           pause_reads;
    logic [3:0]           t_sense;
    logic [7:0]           width;
  } constants_t;

  constants_t constants;
  constants_t constants_q;

  assign constants = constants_t'(constants_free[$bits(constants_t)-1:0]);

  always @(posedge clk) constants_q <= constants;

  cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.host_en = constants.host_en;
    cfg.map_sync = constants.map_sync;
    cfg.map_ack = constants.map_ack;
    cfg.read_run_limit = constants.read_run_limit;
    cfg.pause_reads = constants.pause_reads;
    cfg.timing.t_sense = constants.t_sense;
  end

  // Reset in the first cycle only
  logic started_q = 1'b0;
  logic rst_n;

  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Register ranges: tSENSE is stored as 2 at least and a pulse width as 1 at least
  always_comb begin
    assume (constants.pause_reads <= 8'(PAUSE_MAX));
    assume (constants.t_sense >= 4'd2 && constants.t_sense <= 4'(TSENSE_MAX));
    assume (constants.width >= 8'd1 && constants.width <= 8'(WIDTH_MAX));
    if (started_q) begin
      assume (constants == constants_q);
    end
  end

  // Arbiter under proof
  logic sense_ok;
  logic retry_ack;
  logic lb_start_valid;
  lb_idx_t lb_start_entry;
  logic pre_valid;
  logic pre_host;
  region_t ref_region;
  ladder_step_t ref_step;
  sense_cmd_t arb_sense;
  logic issue_ok;
  logic job_load_ok;
  job_grant_t job;
  logic tel_lend;
  logic paused;
  logic maint_start;
  logic patrol_ack;
  logic idle;

  lzf_op_arb u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_i                 (cfg),
      .rd_arb_sense_i        (sense_free),
      .arb_rd_sense_ok_o     (sense_ok),
      .arb_rd_park_ok_o      (),
      .rd_arb_retry_i        (retry_free),
      .rd_arb_retry_older_i  (1'b0),
      .arb_rd_retry_ack_o    (retry_ack),
      .rd_arb_park_i         ('0),
      .rd_arb_park_wait_i    ('0),
      .rd_arb_park_older_i   (1'b0),
      .arb_rd_park_ack_o     (),
      .arb_rd_hold_o         (),
      .lb_arb_job_i          (lb_job_free),
      .lb_arb_full_i         (lb_full_free),
      .arb_lb_start_valid_o  (lb_start_valid),
      .arb_lb_start_entry_o  (lb_start_entry),
      .wl_map_seq_i          (map_seq_free),
      .arb_wl_pre_valid_o    (pre_valid),
      .arb_wl_pre_load_o     (),
      .arb_wl_pre_host_o     (pre_host),
      .arb_wl_pre_retry_o    (),
      .arb_wl_slot_pick_o    (),
      .wl_xlate_i            (xlate_free),
      .arb_ref_region_o      (ref_region),
      .arb_ref_step_o        (ref_step),
      .ref_arb_codes_i       ('0),
      .dec_arb_ready_i       (dec_ready_free),
      .arb_mp_sense_o        (arb_sense),
      .mp_arb_issue_ok_i     (issue_ok),
      .mp_arb_stream_ok_i    (1'b1),
      .arb_mp_hold_o         (),
      .mp_arb_job_load_ok_i  (job_load_ok),
      .arb_pv_job_o          (job),
      .pv_arb_done_i         (done_free),
      .pv_arb_pause_i        (pause_free),
      .arb_tel_lend_o        (tel_lend),
      .arb_paused_o          (paused),
      .wl_arb_maint_i        (maint_free),
      .wl_arb_maint_first_i  (maint_first_free),
      .wl_arb_rewrite_valid_i(rewrite_valid_free),
      .wl_arb_rewrite_la_i   (rewrite_la_free),
      .arb_wl_maint_start_o  (maint_start),
      .arb_scrub_patrol_ack_o(patrol_ack),
      .arb_idle_o            (idle)
  );

  // Macro port: the arbiter's sense first, then the job's command. A command loaded in cycle c is
  // issued in c+1, and the next one is loaded tSENSE cycles after a sense's issue and W+1 cycles
  // after a pulse's.
  logic cmd_valid_q = 1'b0;
  logic cmd_pulse_q = 1'b0;
  logic [7:0] port_wait_q = '0;
  logic load_ok;
  logic arb_load;
  logic job_load;

  assign load_ok = rst_n && !cmd_valid_q && (port_wait_q == '0);
  assign issue_ok = rst_n && !cmd_valid_q && (port_wait_q <= 8'd1);
  assign job_load_ok = load_ok && !arb_sense.valid;
  assign arb_load = load_ok && arb_sense.valid;
  assign job_load = job_load_ok && pause_free.command;

  always @(posedge clk) begin
    cmd_valid_q <= arb_load || job_load;
    cmd_pulse_q <= job_load && job_pulse_free;
    if (cmd_valid_q) begin
      port_wait_q <= cmd_pulse_q ? constants.width : 8'(constants.t_sense) - 8'd1;
    end else if (port_wait_q != '0) begin
      port_wait_q <= port_wait_q - 8'd1;
    end
  end

  // Line job, from its grant to the sequencer's done pulse
  logic job_run_q = 1'b0;
  logic restore_run_q = 1'b0;

  always @(posedge clk) begin
    if (job.valid) begin
      job_run_q <= 1'b1;
      restore_run_q <= job.kind == JOB_RESTORE;
    end else if (done_free) begin
      job_run_q <= 1'b0;
      restore_run_q <= 1'b0;
    end
  end

  // Sequencer: pause flags and commands only inside a job, a current wait only at a pause point
  // with no command raised, a command held until the port takes it, and done only when no command
  // is left
  logic command_q = 1'b0;
  logic job_load_q = 1'b0;

  always @(posedge clk) begin
    command_q  <= pause_free.command;
    job_load_q <= job_load;
  end

  always_comb begin
    if (!job_run_q) begin
      assume (!done_free);
      assume (pause_free == '0);
    end
    if (pause_free.current_wait) begin
      assume (pause_free.point && !pause_free.command);
    end
    if (job_run_q && command_q && !job_load_q) begin
      assume (pause_free.command);
    end
    if (done_free) begin
      assume (!pause_free.point && !pause_free.command);
    end
  end

  // AXI: a waiting AR keeps its line. Wear leveler: a ready restore comes from a valid REWRITE
  // record, whose line stays as it is while the restore runs, because map writes wait for the job.
  logic sense_wait_q = 1'b0;
  la_t sense_la_q;
  la_t rewrite_la_q;

  always @(posedge clk) begin
    sense_wait_q <= sense_free.valid && !sense_ok;
    sense_la_q <= sense_free.la;
    rewrite_la_q <= rewrite_la_free;
  end

  always_comb begin
    if (sense_wait_q) begin
      assume (sense_free.valid && sense_free.la == sense_la_q);
    end
    if (maint_free.valid && maint_free.kind == JOB_RESTORE) begin
      assume (rewrite_valid_free);
    end
    if (restore_run_q) begin
      assume (rewrite_valid_free && rewrite_la_free == rewrite_la_q);
    end
  end

  // Reads lent since the job's last command, outside a current wait
  logic read_decide;
  logic lend;
  logic [7:0] lent_q = '0;

  assign read_decide = (retry_ack && retry_free.valid) || (sense_ok && sense_free.valid);
  assign lend = job_run_q && read_decide;

  always @(posedge clk) begin
    if (job.valid || job_load) begin
      lent_q <= '0;
    end else if (lend && !pause_free.current_wait && lent_q != '1) begin
      lent_q <= lent_q + 8'd1;
    end
  end

  // Cycles in which the job's command waits for the port after a read was lent, until the port
  // takes it. With P = PAUSE_READS the lent reads hold the port for at most P x (tSENSE+1) cycles
  // from the first of them, and the command is loaded in the cycle after the last one's data.
  logic paused_q = 1'b0;
  wait_t wait_q = '0;
  wait_t wait_max;

  assign wait_max = wait_t'(constants.pause_reads) * (wait_t'(constants.t_sense) + 1'b1) + 1'b1;

  always @(posedge clk) begin
    if (job_load || done_free) begin
      paused_q <= 1'b0;
    end else if (lend) begin
      paused_q <= 1'b1;
    end
    if (job_load || done_free || job.valid) begin
      wait_q <= '0;
    end else if ((paused_q || lend) && pause_free.command && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Properties
  always @(posedge clk) begin
    if (rst_n) begin
      // reads go to the port at once, never behind a job command
      if (arb_sense.valid) begin
        assert (load_ok);
      end

      // while a job runs, only reads are decided, at its pause points with lending on
      if (job_run_q) begin
        assert (!job.valid && !lb_start_valid && !maint_start && !patrol_ack);
        if (pre_valid) begin
          assert (read_decide);
        end
        if (read_decide) begin
          assert (pause_free.point && constants.pause_reads != '0);
        end
      end

      // at most PAUSE_READS reads lent between two job commands outside a current wait
      if (lend && !pause_free.current_wait) begin
        assert (lent_q < constants.pause_reads);
      end

      // after a lent read the job's command waits for the port at most wait_max cycles
      assert (wait_q <= wait_max);

      // the line of a running restore is never granted to a read
      if (restore_run_q) begin
        if (retry_ack && retry_free.valid) begin
          assert (retry_free.la != rewrite_la_free);
        end
        if (sense_ok && sense_free.valid) begin
          assert (sense_free.la != rewrite_la_free);
        end
      end

      // STATUS.PAUSED from the grant of a lent read until the job's next command
      assert (paused == paused_q);
    end
  end

  // Reachability: a command that waited out PAUSE_READS lent reads at the largest tSENSE, a read
  // that waited for a restore to end, a read lent during a restore, and a read lent in a current
  // wait past the count
  logic restore_held_q = 1'b0;

  always @(posedge clk) begin
    if (restore_run_q && sense_free.valid && sense_free.la == rewrite_la_free && !sense_ok) begin
      restore_held_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (job_load && wait_q == wait_max && constants.pause_reads == 8'(PAUSE_MAX)
          && constants.t_sense == 4'(TSENSE_MAX));
      cover (restore_held_q && !restore_run_q && sense_ok && sense_free.valid);
      cover (restore_run_q && lend && sense_free.valid && sense_ok);
      cover (lend && pause_free.current_wait && u_dut.lend_count_q >= constants.pause_reads
          && constants.pause_reads != '0);
    end
  end

endmodule
