// Unit testbench for the patrol, with the read references and stand-ins for the arbiter, the
// sequencer and the wear leveler. The same run is made with one bank and then with two.
module tb_scrub;
  import lzf_pkg::*;

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned EPOCH_SHIFT = 10;
  localparam int unsigned BUCKET_BITS = $clog2(BUCKETS);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Regions with a planned history
  localparam int unsigned REGION_OLD = 1;  // rewrite-all pass on the first lap
  localparam int unsigned REGION_GAP_FIRST = 2;  // rewrite-all, first slot is the gap at start
  localparam int unsigned REGION_WORN = 4;  // worn at start: hardware migration
  localparam int unsigned REGION_SATURATED = 5;  // age stays at its maximum
  localparam int unsigned REGION_NAMED = 6;  // migration named by software
  localparam int unsigned REGION_LATE = 10;  // worn in the middle of its first pass
  localparam int unsigned REGION_SPOILED = 20;  // rewrite-all pass spoiled by HOST_EN
  localparam int unsigned REGION_GAP_LAST = 25;  // rewrite-all, last slot is the gap
  localparam int unsigned REGION_LATE_HIGH = 28;  // as REGION_LATE, in bank 1 with two banks
  localparam int unsigned REGION_LAST = 31;  // rewrite-all, holds the last slot

  int unsigned seed = 1;
  int unsigned banks = 1;
  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_scrub: cycle watchdog at %0d cycles", cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  // Map of the configuration under test
  function automatic int unsigned last_slot();
    return LINES / banks;
  endfunction

  // DUT connections. Each configuration has its own patrol, held in reset while the other runs.
  cfg_t cfg;
  logic busy;
  logic arvalid;
  logic awvalid;
  slot_t [BANKS_MAX-1:0] gap;
  logic [REGIONS-1:0] region_fmt;
  logic [REGIONS-1:0] region_migrate;
  logic [REGIONS-1:0][BUCKET_BITS-1:0] age_bucket;
  logic [REGIONS-1:0][BUCKET_BITS-1:0] wear_bucket;
  logic epoch;
  patrol_req_t patrol;
  logic patrol_ack;
  job_result_t result;
  region_cmd_t region_cmd;
  age_set_t age_set;
  line_event_t uncorr;
  logic migrate_done;
  logic pwr_due;
  logic pwr_idle;
  region_event_t prog;
  map_wr_t reg_wr;
  logic [APB_ADDR_W-1:2] reg_addr;
  logic [APB_DATA_W-1:0] ref_rdata;
  logic ref_hit;
  logic ref_wr_err;
  ref_set_t arb_codes;
  ref_set_t pv_codes;

  typedef struct packed {
    patrol_req_t patrol;
    region_cmd_t region_cmd;
    age_set_t    age_set;
    line_event_t uncorr;
    logic        migrate_done;
    logic        pwr_due;
    logic        pwr_idle;
  } scrub_out_t;

  scrub_out_t [BANKS_MAX-1:0] scrub_out;

  lzf_scrub u_scrub (
      .clk                     (clk),
      .rst_n                   (rst_n && (banks == 1)),
      .cfg_i                   (cfg),
      .busy_i                  (busy),
      .s_axi_arvalid_i         (arvalid),
      .s_axi_awvalid_i         (awvalid),
      .wl_scrub_gap_i          (gap[0]),
      .wl_scrub_format_i       (region_fmt),
      .wl_scrub_migrate_i      (region_migrate),
      .ref_scrub_age_bucket_i  (age_bucket),
      .ref_scrub_wear_bucket_i (wear_bucket),
      .ref_scrub_epoch_i       (epoch),
      .scrub_arb_patrol_o      (scrub_out[0].patrol),
      .arb_scrub_patrol_ack_i  (patrol_ack && (banks == 1)),
      .pv_job_result_i         (result),
      .scrub_wl_region_o       (scrub_out[0].region_cmd),
      .scrub_ref_age_o         (scrub_out[0].age_set),
      .scrub_tel_uncorr_o      (scrub_out[0].uncorr),
      .scrub_tel_migrate_done_o(scrub_out[0].migrate_done),
      .scrub_pwr_due_o         (scrub_out[0].pwr_due),
      .scrub_pwr_idle_o        (scrub_out[0].pwr_idle)
  );

  lzf_scrub #(
      .BANKS(2)
  ) u_scrub_banks (
      .clk                     (clk),
      .rst_n                   (rst_n && (banks == 2)),
      .cfg_i                   (cfg),
      .busy_i                  (busy),
      .s_axi_arvalid_i         (arvalid),
      .s_axi_awvalid_i         (awvalid),
      .wl_scrub_gap_i          (gap),
      .wl_scrub_format_i       (region_fmt),
      .wl_scrub_migrate_i      (region_migrate),
      .ref_scrub_age_bucket_i  (age_bucket),
      .ref_scrub_wear_bucket_i (wear_bucket),
      .ref_scrub_epoch_i       (epoch),
      .scrub_arb_patrol_o      (scrub_out[1].patrol),
      .arb_scrub_patrol_ack_i  (patrol_ack && (banks == 2)),
      .pv_job_result_i         (result),
      .scrub_wl_region_o       (scrub_out[1].region_cmd),
      .scrub_ref_age_o         (scrub_out[1].age_set),
      .scrub_tel_uncorr_o      (scrub_out[1].uncorr),
      .scrub_tel_migrate_done_o(scrub_out[1].migrate_done),
      .scrub_pwr_due_o         (scrub_out[1].pwr_due),
      .scrub_pwr_idle_o        (scrub_out[1].pwr_idle)
  );

  assign patrol = scrub_out[banks-1].patrol;
  assign region_cmd = scrub_out[banks-1].region_cmd;
  assign age_set = scrub_out[banks-1].age_set;
  assign uncorr = scrub_out[banks-1].uncorr;
  assign migrate_done = scrub_out[banks-1].migrate_done;
  assign pwr_due = scrub_out[banks-1].pwr_due;
  assign pwr_idle = scrub_out[banks-1].pwr_idle;

  lzf_read_ref u_read_ref (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_i                  (cfg),
      .arb_ref_region_i       ('0),
      .arb_ref_step_i         ('0),
      .ref_arb_codes_o        (arb_codes),
      .pv_ref_region_i        ('0),
      .ref_pv_codes_o         (pv_codes),
      .pv_ref_prog_i          (prog),
      .scrub_ref_age_i        (age_set),
      .ref_scrub_age_bucket_o (age_bucket),
      .ref_scrub_wear_bucket_o(wear_bucket),
      .ref_scrub_epoch_o      (epoch),
      .reg_unit_wr_i          (reg_wr),
      .reg_unit_addr_i        (reg_addr),
      .ref_reg_rdata_o        (ref_rdata),
      .ref_reg_hit_o          (ref_hit),
      .ref_reg_wr_err_o       (ref_wr_err)
  );

  // Configuration at its register reset values, with short epochs
  function automatic cfg_t default_cfg();
    cfg_t c;
    c = '0;
    c.scrub_pause = 1'b1;
    c.timing = '{t_sense: 4'd8, t_reset: 8'd4, t_set: 8'd24, t_pset: 8'd8, t_pwrup: 8'd16};
    c.read_run_limit = 8'd8;
    c.gap_interval = 16'd100;
    c.scrub_idle = 16'd1024;
    c.refresh_bits = 3'd2;
    c.refresh_age = 2'd3;
    c.migrate_wear = 2'd3;
    c.epoch_shift = 5'(EPOCH_SHIFT);
    c.age_thresh[0] = 16'h0010;
    c.age_thresh[1] = 16'h0400;
    c.age_thresh[2] = 16'h1000;
    c.wear_thresh[0] = 24'h000400;
    c.wear_thresh[1] = 24'h004000;
    c.wear_thresh[2] = 24'h040000;
    for (int i = 0; i < REF_TABLE_ENTRIES; i++) begin
      c.ref_table[i] = '{r2: 6'd40, r1: 6'd22, r0: 6'd17};
    end
    return c;
  endfunction

  // The patrol's place is a bank and a slot of that bank
  function automatic int unsigned region_of(int unsigned bank, int unsigned slot);
    int unsigned regions;
    regions = REGIONS / banks;
    return bank * regions + ((slot == last_slot()) ? regions - 1 : slot >> REGION_SHIFT);
  endfunction

  // First slot of a region, and its bank
  function automatic int unsigned region_bank(int unsigned r);
    return r / (REGIONS / banks);
  endfunction

  function automatic int unsigned region_slot(int unsigned r);
    return (r % (REGIONS / banks)) << REGION_SHIFT;
  endfunction

  function automatic int unsigned bucket_of(int unsigned value, int unsigned t0, int unsigned t1,
                                            int unsigned t2);
    return int'(value >= t0) + int'(value >= t1) + int'(value >= t2);
  endfunction

  // Model of the region counters: epoch steps every 2^EPOCH_SHIFT cycles from reset, restored
  // values and program counts, and the ages written at the end of rewrite-all passes
  longint unsigned epochs_total;
  int unsigned model_age[REGIONS];
  int unsigned model_pcount[REGIONS];
  int unsigned epoch_count;

  // Model of the patrol
  int unsigned model_bank;
  int unsigned model_slot;
  bit model_fresh;
  bit model_active;
  bit model_rewrite_all;
  bit model_migrating;
  longint unsigned model_pass_epochs;
  bit visit_open;
  bit host_en_q;
  bit migrate_off_q;
  int unsigned model_idle;
  bit offered_q;
  int unsigned visits;
  int unsigned laps;
  int unsigned rewrite_visits;
  int unsigned migrating_visits;
  int unsigned uncorr_visits;
  int unsigned saves;
  int unsigned skips;
  int unsigned age_writes;
  int unsigned done_count[REGIONS];
  int unsigned done_expected[REGIONS];
  int unsigned start_count[REGIONS];
  int unsigned done_deadline[REGIONS];
  bit done_wanted[REGIONS];
  int unsigned start_wanted_since[REGIONS];
  int unsigned uncorr_wanted;
  la_t uncorr_la_wanted;
  int unsigned uncorr_deadline;
  int unsigned pacing_checks;

  // Stand-in stimulus state
  int unsigned host_burst;
  int unsigned move_busy;
  int unsigned ack_delay;
  bit ack_armed;
  int unsigned job_left;
  int unsigned restore_left;
  slot_t job_slot;
  int unsigned job_bank;
  int unsigned move_bank;
  logic job_uncorr;
  logic job_saved;
  int unsigned wl_delay;
  region_cmd_t wl_cmd;
  int unsigned stand_epoch_count;
  bit host_activity;
  bit moves_on;
  int unsigned uncorr_percent;

  function automatic la_t la_of(int unsigned bank, slot_t slot);
    la_t la;
    la = la_t'(slot) ^ 15'h2a5b;
    if (banks > 1) la[BANK_LA_BIT] = bank[0];
    return la;
  endfunction

  // Arbiter, sequencer and wear leveler stand-ins, and the host
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      arvalid <= 1'b0;
      awvalid <= 1'b0;
      patrol_ack <= 1'b0;
      result <= '0;
      host_burst = 0;
      move_busy = 0;
      ack_armed = 1'b0;
      ack_delay = 0;
      job_left = 0;
      restore_left = 0;
      wl_delay = 0;
      wl_cmd = '0;
      stand_epoch_count = 0;
    end else begin
      patrol_ack <= 1'b0;
      result <= '0;

      // Host bursts and gap moves; a move changes GAP in its last busy cycle
      if (host_burst > 0) begin
        host_burst--;
      end else if (host_activity && (job_left == 0) && (restore_left == 0) && !patrol_ack
                   && ($urandom_range(
              0, 199
          ) == 0)) begin
        host_burst = $urandom_range(1, 40);
      end
      if (move_busy > 0) begin
        move_busy--;
        if (move_busy == 0) begin
          gap[move_bank] <= (gap[move_bank] == 0) ? slot_t'(last_slot()) : gap[move_bank] - 1'b1;
        end
      end else if (moves_on && (host_burst > 0) && (job_left == 0) && !patrol_ack
                   && ($urandom_range(
              0, 99
          ) == 0)) begin
        move_busy = $urandom_range(3, 12);
        move_bank = $urandom_range(0, banks - 1);
      end

      // Patrol grant: taken only while the host and the macro are quiet
      if ((job_left == 0) && (restore_left == 0) && !patrol_ack) begin
        if (patrol.valid && !busy && !arvalid && !awvalid && (move_busy == 0)) begin
          if (!ack_armed) begin
            ack_armed = 1'b1;
            ack_delay = $urandom_range(0, 2);
          end
          if (ack_delay == 0) begin
            patrol_ack <= 1'b1;
            ack_armed = 1'b0;
            job_slot = patrol.slot;
            job_bank = patrol.bank;
            job_left = $urandom_range(1, 6);
            job_uncorr = ($urandom_range(0, 99) < uncorr_percent);
            job_saved = !job_uncorr &&
                (patrol.rewrite_all || patrol.migrating || ($urandom_range(0, 9) == 0));
          end else begin
            ack_delay--;
          end
        end else begin
          ack_armed = 1'b0;
        end
      end else if (job_left > 0) begin
        // The last visit of the first rewrite-all region completes in the cycle of an epoch
        // step, and the age write of the last region lands in one. Both steps count.
        if (!((job_left == 1) && (job_bank == region_bank(
                REGION_OLD
            )) && (job_slot == slot_t'(region_slot(
                REGION_OLD + 1
            ) - 1)) && (stand_epoch_count != (1 << EPOCH_SHIFT) - 2)) &&
                !((job_left == 1) && (job_bank == banks - 1) && (job_slot == slot_t'(last_slot()))
                  && (stand_epoch_count != (1 << EPOCH_SHIFT) - 3))) begin
          job_left--;
        end
        if (job_left == 0) begin
          result <= '{
              valid: 1'b1,
              kind: JOB_PATROL,
              bank: bank_t'(job_bank),
              la: la_of(job_bank, job_slot),
              slot: job_slot,
              programmed: job_saved,
              spares: '0,
              src_uncorr: job_uncorr,
              saved: job_saved,
              write_fail: 1'b0
          };
          if (job_saved) begin
            restore_left = $urandom_range(4, 10);
          end
        end
      end else if (restore_left > 0) begin
        restore_left--;
        if (restore_left == 0) begin
          result <= '{
              valid: 1'b1,
              kind: JOB_RESTORE,
              bank: bank_t'(job_bank),
              la: la_of(job_bank, job_slot),
              slot: job_slot,
              programmed: 1'b1,
              spares: '0,
              src_uncorr: 1'b0,
              saved: 1'b0,
              write_fail: 1'b0
          };
        end
      end

      stand_epoch_count = (stand_epoch_count == (1 << EPOCH_SHIFT) - 1) ? 0 : stand_epoch_count + 1;
      busy <= (host_burst > 0) || (move_busy > 0) || (job_left > 0) || (restore_left > 0)
          || patrol_ack;
      arvalid <= (host_burst > 0) && ($urandom_range(0, 3) == 0);
      awvalid <= (host_burst > 0) && ($urandom_range(0, 5) == 0);

      // Wear leveler: a region command reaches the map bits one to three cycles later
      if (wl_delay > 0) begin
        wl_delay--;
        if (wl_delay == 0) begin
          if (wl_cmd.op == REGION_MIGRATE_START) begin
            region_fmt[wl_cmd.region] <= 1'b1;
            region_migrate[wl_cmd.region] <= 1'b1;
          end else begin
            region_migrate[wl_cmd.region] <= 1'b0;
          end
        end
      end
      if (region_cmd.valid) begin
        if (wl_delay != 0) begin
          fail("region command while the last one has not landed");
        end
        wl_cmd   = region_cmd;
        wl_delay = $urandom_range(1, 3);
      end
    end
  end

  // Flags and idle count that the patrol saw in the cycle before, when it raised its request
  bit expect_rewrite_all;
  bit expect_migrating;
  int unsigned model_idle_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_count = 0;
      epochs_total = 0;
      model_bank = 0;
      model_slot = 0;
      model_fresh = 1'b1;
      model_active = 1'b0;
      visit_open = 1'b0;
      model_idle = 0;
      offered_q = 1'b0;
      host_en_q = 1'b0;
      migrate_off_q = 1'b0;
    end else begin
      bit patrol_enabled;
      bit tick;
      int unsigned r;

      patrol_enabled = cfg.host_en && !cfg.scrub_pause;

      // Epoch steps of the read references, from our own count
      tick = (epoch_count == (1 << EPOCH_SHIFT) - 1);
      epoch_count = tick ? 0 : epoch_count + 1;
      if (epoch != tick) begin
        fail($sformatf("epoch step %0b, expected %0b", epoch, tick));
      end

      // Request checks and idle pacing
      if (patrol.valid) begin
        if (!patrol_enabled) begin
          fail("patrol request while the patrol is off");
        end
        if ((patrol.slot != slot_t'(model_slot)) || (int'(patrol.bank) != model_bank)) begin
          fail($sformatf(
               "patrol offers slot %0d of bank %0d, expected %0d of bank %0d",
               patrol.slot,
               patrol.bank,
               model_slot,
               model_bank
               ));
        end
        if (!offered_q) begin
          if (model_idle_before < cfg.scrub_idle) begin
            fail($sformatf(
                 "patrol request after %0d idle cycles, SCRUB_IDLE %0d",
                 model_idle_before,
                 cfg.scrub_idle
                 ));
          end
          pacing_checks++;
        end
      end else if (!visit_open && patrol_enabled && (model_idle >= cfg.scrub_idle) && offered_q
                   && (slot_t'(model_slot) != gap[model_bank]) && !patrol_ack) begin
        fail("patrol request withdrawn while due");
      end
      if (pwr_due != (patrol_enabled && (model_idle >= cfg.scrub_idle))) begin
        fail($sformatf("due %0b with idle count %0d", pwr_due, model_idle));
      end
      if (pwr_idle ? (visit_open || patrol.valid) : !(visit_open || patrol.valid || offered_q))
          begin
        fail($sformatf(
             "between-lines hint %0b, visit open %0b, request %0b",
             pwr_idle,
             visit_open,
             patrol.valid
             ));
      end

      // Flags of a request raised in the cycle before
      if (patrol.valid && !offered_q) begin
        if (patrol.rewrite_all != expect_rewrite_all) begin
          fail($sformatf(
               "slot %0d rewrite_all %0b, expected %0b",
               model_slot,
               patrol.rewrite_all,
               expect_rewrite_all
               ));
        end
        if (patrol.migrating != expect_migrating) begin
          fail(
              $sformatf(
              "slot %0d migrating %0b, expected %0b", model_slot, patrol.migrating, expect_migrating
              ));
        end
      end
      r = region_of(model_bank, model_slot);
      expect_rewrite_all = model_fresh ?
          (bucket_of(model_age[r], cfg.age_thresh[0], cfg.age_thresh[1], cfg.age_thresh[2]) >=
           cfg.refresh_age) : (model_active && model_rewrite_all);
      expect_migrating = region_migrate[r];
      model_idle_before = model_idle;

      // Region counters
      if (tick) begin
        epochs_total++;
      end
      for (int i = 0; i < REGIONS; i++) begin
        if (tick && (model_age[i] < AGE_MAX)) begin
          model_age[i]++;
        end
      end
      if (prog.valid) begin
        model_pcount[prog.region]++;
      end

      // Visit start; the first visit of a region starts its pass
      if (patrol_ack) begin
        visit_open = 1'b1;
        visits++;
        if (patrol.rewrite_all) rewrite_visits++;
        if (patrol.migrating) migrating_visits++;
      end
      if (patrol_ack && model_fresh) begin
        model_fresh = 1'b0;
        model_active = 1'b1;
        model_rewrite_all = patrol.rewrite_all;
        model_migrating = patrol.migrating;
        model_pass_epochs = 0;
      end else if (tick && model_active && (model_pass_epochs < AGE_MAX)) begin
        model_pass_epochs++;
      end

      // Visit result: an uncorrectable one is reported once, and the patrol moves on
      if (result.valid && (result.kind == JOB_PATROL)) begin
        if (!visit_open) begin
          fail("patrol result without a visit");
        end
        visit_open = 1'b0;
        if (result.src_uncorr) begin
          uncorr_visits++;
          if (uncorr_wanted != 0) begin
            fail("uncorrectable visit before the last was reported");
          end
          uncorr_wanted = 1;
          uncorr_la_wanted = result.la;
          uncorr_deadline = 2;
        end
        if (result.saved) saves++;
        model_advance();
      end else if (!visit_open && patrol_enabled && (slot_t'(model_slot) == gap[model_bank])
                   && !patrol_ack) begin
        skips++;
        model_advance();
      end

      if (!cfg.host_en) begin
        model_active = 1'b0;
      end

      // Reported uncorrectable visits
      if (uncorr.valid) begin
        if (uncorr_wanted == 0) begin
          fail("uncorrectable patrol event without an uncorrectable visit");
        end else if (uncorr.la != uncorr_la_wanted) begin
          fail($sformatf(
               "uncorrectable patrol event for LA %0h, expected %0h", uncorr.la, uncorr_la_wanted));
        end
        uncorr_wanted = 0;
      end else if (uncorr_wanted != 0) begin
        if (uncorr_deadline == 0) begin
          fail("uncorrectable visit not reported");
          uncorr_wanted = 0;
        end else begin
          uncorr_deadline--;
        end
      end

      // Region commands
      if (region_cmd.valid) begin
        r = region_cmd.region;
        if (region_cmd.op == REGION_MIGRATE_DONE) begin
          done_count[r]++;
          if (!done_wanted[r]) begin
            fail($sformatf("migration of region %0d ended without a complete pass", r));
          end
          done_wanted[r] = 1'b0;
          if (!migrate_done) begin
            fail("MIGRATE_DONE cause missing");
          end
        end else begin
          start_count[r]++;
          if (!host_en_q) begin
            fail($sformatf("migration of region %0d started with HOST_EN clear", r));
          end
          if (migrate_off_q) begin
            fail($sformatf("migration of region %0d started with migration off", r));
          end
          if ((region_fmt[r] != FMT_T2) || region_migrate[r]) begin
            fail($sformatf("migration of region %0d started twice", r));
          end
          if (bucket_of(
                  model_pcount[r], cfg.wear_thresh[0], cfg.wear_thresh[1], cfg.wear_thresh[2]
              ) < cfg.migrate_wear) begin
            fail($sformatf("migration of region %0d started below MIGRATE_WEAR", r));
          end
        end
      end
      for (int i = 0; i < REGIONS; i++) begin
        if (done_wanted[i]) begin
          if (done_deadline[i] == 0) begin
            fail($sformatf("no MIGRATE_DONE for region %0d after its pass", i));
            done_wanted[i] = 1'b0;
          end else begin
            done_deadline[i]--;
          end
        end
        if (cfg.host_en && !cfg.migrate_off && (region_fmt[i] == FMT_T2) && !region_migrate[i]
            && (bucket_of(
                model_pcount[i], cfg.wear_thresh[0], cfg.wear_thresh[1], cfg.wear_thresh[2]
            ) >= cfg.migrate_wear)) begin
          start_wanted_since[i]++;
          if (start_wanted_since[i] == 100) begin
            fail($sformatf("region %0d worn to MIGRATE_WEAR but not migrated", i));
          end
        end else begin
          start_wanted_since[i] = 0;
        end
      end

      // Idle count of the next cycle
      if (patrol_ack || !patrol_enabled || busy || arvalid || awvalid) begin
        model_idle = 0;
      end else if (model_idle < cfg.scrub_idle) begin
        model_idle++;
      end
      offered_q = patrol.valid;
      host_en_q = cfg.host_en;
      migrate_off_q = cfg.migrate_off;
    end
  end

  // The patrol leaves model_slot. Leaving a region ends its pass: a rewrite-all pass sets the
  // age to the epochs since its first visit, and a pass that began migrating ends the migration.
  task automatic model_advance();
    int unsigned r;
    r = region_of(model_bank, model_slot);
    if (model_slot == last_slot()) begin
      model_slot = 0;
      model_bank = (model_bank + 1) % banks;
      if (model_bank == 0) begin
        laps++;
      end
    end else begin
      model_slot++;
    end
    if (region_of(model_bank, model_slot) != r) begin
      if (model_active) begin
        if (model_rewrite_all) begin
          age_writes++;
          model_age[r] = int'(model_pass_epochs);
        end
        if (model_migrating && region_migrate[r]) begin
          done_wanted[r]   = 1'b1;
          done_deadline[r] = 40;
          done_expected[r]++;
        end
      end
      model_active = 1'b0;
      model_fresh  = 1'b1;
    end
  endtask

  // Counter writes through the register side door, with HOST_EN clear
  task automatic counter_write(logic [APB_ADDR_W-1:2] addr, logic [APB_DATA_W-1:0] data);
    @(negedge clk);
    reg_wr = '{write: 1'b1, addr: addr, wdata: data};
    @(negedge clk);
    reg_wr = '0;
    @(negedge clk);
  endtask

  task automatic restore_age(int unsigned r, int unsigned value);
    counter_write(RA_AGE0 + 10'(r), value);
    model_age[r] = value;
  endtask

  task automatic restore_pcount(int unsigned r, int unsigned value);
    counter_write(RA_PCOUNT0 + 10'(r), value);
    model_pcount[r] = value;
  endtask

  task automatic check_ages(string where);
    for (int r = 0; r < REGIONS; r++) begin
      @(negedge clk);
      reg_addr = RA_AGE0 + 10'(r);
      #1;
      if (ref_rdata[AGE_W-1:0] != AGE_W'(model_age[r])) begin
        fail($sformatf(
             "%s: region %0d age %0d, expected %0d", where, r, ref_rdata[AGE_W-1:0], model_age[r]));
      end
    end
  endtask

  // Waits until the patrol is just past the given slot of a region
  task automatic wait_slot(int unsigned r, int unsigned offset, int unsigned lap);
    int unsigned slot;
    slot = region_slot(r) + offset;
    while (!((laps == lap) && (model_bank == region_bank(
        r
    )) && (model_slot >= slot) && (model_slot < slot + 64))) begin
      @(posedge clk);
    end
  endtask

  task automatic program_event(int unsigned r);
    @(negedge clk);
    prog = '{valid: 1'b1, region: region_t'(r)};
    @(negedge clk);
    prog = '0;
  endtask

  // One run of the scenario in the configuration of bank_count banks
  task automatic run(int unsigned bank_count);
    rst_n = 1'b0;
    @(negedge clk);
    banks = bank_count;
    cfg = default_cfg();
    reg_wr = '0;
    reg_addr = '0;
    prog = '0;
    gap[0] = slot_t'(region_slot(REGION_GAP_FIRST));
    gap[1] = slot_t'(last_slot());
    visits = 0;
    laps = 0;
    rewrite_visits = 0;
    migrating_visits = 0;
    uncorr_visits = 0;
    saves = 0;
    skips = 0;
    age_writes = 0;
    pacing_checks = 0;
    uncorr_wanted = 0;
    region_fmt = '0;
    region_migrate = '0;
    host_activity = 1'b0;
    moves_on = 1'b0;
    uncorr_percent = 3;
    for (int r = 0; r < REGIONS; r++) begin
      model_age[r] = 0;
      model_pcount[r] = 0;
      done_count[r] = 0;
      done_expected[r] = 0;
      start_count[r] = 0;
      done_wanted[r] = 1'b0;
      start_wanted_since[r] = 0;
    end
    region_fmt[REGION_NAMED] = 1'b1;
    region_migrate[REGION_NAMED] = 1'b1;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Restored counters, with host access off: no visit and no migration
    cfg.scrub_pause = 1'b0;
    cfg.refresh_age = 2'd2;
    cfg.scrub_idle = 16'd8;
    restore_age(REGION_OLD, 'h500);
    restore_age(REGION_GAP_FIRST, 'h600);
    restore_age(REGION_SATURATED, 'hffff);
    restore_age(REGION_SPOILED, 'h600);
    restore_age(REGION_GAP_LAST, 'h500);
    restore_age(REGION_LAST, 'h800);
    restore_pcount(REGION_WORN, 'h40000);
    restore_pcount(REGION_LATE, 'h3ffff);
    restore_pcount(REGION_LATE_HIGH, 'h3ffff);
    repeat (200) @(posedge clk);
    if (visits != 0 || start_count[REGION_WORN] != 0) begin
      fail("patrol or migration with HOST_EN clear");
    end
    check_ages("after restore");

    // Host access on with migration off: the worn region stays at t=2
    @(negedge clk);
    cfg.scrub_pause = 1'b1;
    cfg.migrate_off = 1'b1;
    cfg.host_en = 1'b1;
    repeat (200) @(posedge clk);
    if (start_count[REGION_WORN] != 0) fail("worn region migrated with migration off");

    // Migration on, patrol paused: the worn region starts its migration
    @(negedge clk);
    cfg.migrate_off = 1'b0;
    repeat (200) @(posedge clk);
    if (visits != 0) fail("patrol while paused");
    if (start_count[REGION_WORN] != 1) fail("worn region not migrated");

    // Migration off again: the worn and the named region still end their migrations in
    // the first lap
    @(negedge clk);
    cfg.migrate_off = 1'b1;

    // Idle pacing against host traffic and gap moves
    @(negedge clk);
    cfg.scrub_pause = 1'b0;
    cfg.scrub_idle  = 16'd40;
    host_activity   = 1'b1;
    while (visits < 300) @(posedge clk);
    check_ages("after the paced visits");

    // Fast patrol through the first lap, with the planned events on the way. Gap moves start
    // once the gap at the first slot of its region has been passed.
    @(negedge clk);
    cfg.scrub_idle = 16'd2;
    wait_slot(REGION_GAP_FIRST + 1, 0, 0);
    moves_on = 1'b1;
    wait_slot(REGION_LATE, 300, 0);
    if (done_count[REGION_WORN] != 1 || done_count[REGION_NAMED] != 1) begin
      fail("a migration in progress did not end with migration off");
    end
    @(negedge clk);
    cfg.migrate_off = 1'b0;
    program_event(REGION_LATE);
    wait_slot(REGION_SPOILED, 500, 0);
    @(negedge clk);
    cfg.host_en = 1'b0;
    moves_on = 1'b0;
    repeat (50) @(posedge clk);
    // Software moves the gap to the last slot of a region while host access is off
    while (move_busy != 0) @(posedge clk);
    @(negedge clk);
    gap[region_bank(REGION_GAP_LAST)] = slot_t'(region_slot(REGION_GAP_LAST) + 1023);
    @(negedge clk);
    cfg.host_en = 1'b1;
    wait_slot(REGION_SPOILED + 2, 100, 0);
    @(negedge clk);
    cfg.scrub_pause = 1'b1;
    repeat (300) @(posedge clk);
    if (patrol.valid) fail("patrol request while paused");
    @(negedge clk);
    cfg.scrub_pause = 1'b0;
    cfg.scrub_idle = 16'd0;
    host_activity = 1'b0;
    moves_on = 1'b0;
    wait_slot(REGION_LATE_HIGH, 300, 0);
    program_event(REGION_LATE_HIGH);

    // Second lap up to past the late region, then a last look at every age
    wait_slot(0, 64, 1);
    check_ages("after the first lap");
    if (model_age[REGION_SPOILED] < 'h600) fail("a spoiled pass rewrote its region's age");
    wait_slot(REGION_LATE_HIGH + 1, 64, 1);
    repeat (100) @(posedge clk);
    check_ages("at the end");

    // Migrations: the worn and the named region end in the first lap, the late one in the
    // second, and an ended region is not started again
    if (done_count[REGION_WORN] != 1) fail("worn region: migration not ended once");
    if (done_count[REGION_NAMED] != 1) fail("named region: migration not ended once");
    if (done_count[REGION_LATE] != 1) fail("late region: migration not ended once");
    if (start_count[REGION_LATE] != 1) fail("late region: migration not started once");
    if (done_count[REGION_LATE_HIGH] != 1) fail("late high region: migration not ended once");
    if (start_count[REGION_LATE_HIGH] != 1) begin
      fail("late high region: migration not started once");
    end
    for (int r = 0; r < REGIONS; r++) begin
      if (done_count[r] != done_expected[r]) begin
        fail($sformatf(
             "region %0d: %0d migrations ended, expected %0d", r, done_count[r], done_expected[r]));
      end
    end
    if (model_age[REGION_OLD] >= 'h400 || model_age[REGION_LAST] >= 'h400
        || model_age[REGION_GAP_FIRST] >= 'h400 || model_age[REGION_GAP_LAST] >= 'h400) begin
      fail($sformatf(
           "a rewrite-all pass left its region old: %0d %0d %0d %0d",
           model_age[REGION_OLD],
           model_age[REGION_LAST],
           model_age[REGION_GAP_FIRST],
           model_age[REGION_GAP_LAST]
           ));
    end
    if (pacing_checks < 300 || uncorr_visits == 0 || saves == 0 || skips == 0
        || age_writes < 4 || rewrite_visits == 0 || migrating_visits == 0) begin
      fail($sformatf(
           "too little seen: %0d requests, %0d uncorrectable, %0d saves, %0d gap skips, %0d age writes",
           pacing_checks,
           uncorr_visits,
           saves,
           skips,
           age_writes
           ));
    end

    $display(
        "%0d bank(s): visits %0d in %0d laps, rewrite-all %0d, migrating %0d, uncorrectable %0d, saves %0d",
        banks, visits, laps, rewrite_visits, migrating_visits, uncorr_visits, saves);
    $display("%0d bank(s): gap skips %0d, age writes %0d, requests paced %0d, epochs %0d", banks,
             skips, age_writes, pacing_checks, epochs_total);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    run(1);
    run(2);
    if (errors == 0) begin
      $display("PASS tb_scrub: %0d cycles", cycle);
    end else begin
      $display("FAIL tb_scrub: %0d errors", errors);
    end
    $finish;
  end

endmodule
