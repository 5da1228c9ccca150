// Unit testbench of the program-and-verify sequencer and the current scheduler
module tb_pv;
  import lzf_pkg::*;
  import lzf_ref_codec_pkg::*;

  localparam int unsigned POOL = 8;
  localparam int unsigned JOB_TIMEOUT = 100000;
  localparam int unsigned PHASE_TIMEOUT = 20000;
  localparam int unsigned SOLO_PHASES = 300;

  // Fill-read outcomes of the decoder stand-in
  localparam int FILL_CLEAN = 0;
  localparam int FILL_ODD_UNCORR = 1;
  localparam int FILL_EVEN_UNCORR = 2;
  localparam int FILL_CORR = 3;

  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  cfg_t cfg_solo;
  int errors = 0;
  int unsigned rng = 1;
  int unsigned rng_solo = 7;
  int unsigned rng_dec = 3;
  longint unsigned cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Each thread draws from its own generator, so the sequence does not depend on the simulator's
  // ordering of processes within a cycle
  function automatic int unsigned step_random(ref int unsigned state);
    state = state * 32'd1664525 + 32'd1013904223;
    return state >> 8;
  endfunction

  function automatic int unsigned next_random();
    return step_random(rng);
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return step_random(rng) % limit;
  endfunction

  function automatic int unsigned solo_below(int unsigned limit);
    return step_random(rng_solo) % limit;
  endfunction

  function automatic int unsigned dec_below(int unsigned limit);
    return step_random(rng_dec) % limit;
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // Sequencer, scheduler and encoder with their stand-ins
  job_grant_t arb_pv_job = '0;
  logic pv_arb_done;
  lb_idx_t pv_lb_rd_entry;
  lb_line_t lb_pv_line;
  lb_fill_t pv_lb_fill;
  job_done_t pv_job_done;
  enc_req_t pv_enc_req;
  enc_res_t enc_pv_res;
  sense_cmd_t pv_mp_sense;
  logic mp_pv_sense_ready;
  sense_res_t mp_sense;
  dec_res_t dec_res;
  region_t pv_ref_region;
  ref_set_t ref_pv_codes;
  region_event_t pv_ref_prog;
  pulse_cmd_t pv_cs_phase;
  logic cs_pv_phase_done;
  cs_pause_t cs_pv_pause;
  job_pause_t pv_arb_pause;
  logic pv_fill_fail;
  logic pv_write_fail;
  logic pv_idle;
  logic [SPARE_W:0] spare_ptr = 7'(SPARES);
  job_result_t pv_job_result;
  line_event_t pv_line_event;
  resid_event_t pv_resid_event;
  pulse_cmd_t cs_mp_pulse;
  logic mp_cs_pulse_ready;
  logic mp_cs_pulse_done;
  units_t cur_req_units;
  units_t cur_req_min;
  units_t cur_grant_units;
  logic cs_idle;
  logic pulse_en;
  pulse_cmd_t pulse_active;

  lzf_pv_seq u_pv_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg),
      .arb_pv_job_i       (arb_pv_job),
      .wl_pv_spare_ptr_i  (spare_ptr),
      .pv_arb_done_o      (pv_arb_done),
      .pv_lb_rd_entry_o   (pv_lb_rd_entry),
      .lb_pv_line_i       (lb_pv_line),
      .pv_lb_fill_o       (pv_lb_fill),
      .pv_job_done_o      (pv_job_done),
      .pv_enc_req_o       (pv_enc_req),
      .enc_pv_res_i       (enc_pv_res),
      .pv_mp_sense_o      (pv_mp_sense),
      .mp_pv_sense_ready_i(mp_pv_sense_ready),
      .mp_sense_i         (mp_sense),
      .mp_verify_i        (mp_sense),
      .dec_pv_res_i       (dec_res),
      .pv_ref_region_o    (pv_ref_region),
      .ref_pv_codes_i     (ref_pv_codes),
      .pv_ref_prog_o      (pv_ref_prog),
      .pv_cs_phase_o      (pv_cs_phase),
      .cs_pv_phase_done_i (cs_pv_phase_done),
      .cs_pv_pause_i      (cs_pv_pause),
      .pv_arb_pause_o     (pv_arb_pause),
      .pv_fill_fail_o     (pv_fill_fail),
      .pv_write_fail_o    (pv_write_fail),
      .pv_job_result_o    (pv_job_result),
      .pv_line_event_o    (pv_line_event),
      .pv_resid_event_o   (pv_resid_event),
      .pv_idle_o          (pv_idle)
  );

  lzf_cur_sched u_cur_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg),
      .pv_cs_phase_i      (pv_cs_phase),
      .cs_pv_phase_done_o (cs_pv_phase_done),
      .cs_mp_pulse_o      (cs_mp_pulse),
      .mp_cs_pulse_ready_i(mp_cs_pulse_ready),
      .mp_cs_pulse_done_i (mp_cs_pulse_done),
      .cs_pv_pause_o      (cs_pv_pause),
      .cur_req_units      (cur_req_units),
      .cur_req_min        (cur_req_min),
      .cur_grant_units    (cur_grant_units),
      .cs_idle_o          (cs_idle)
  );

  lzf_line_enc u_line_enc (
      .clk      (clk),
      .rst_n    (rst_n),
      .enc_req_i(pv_enc_req),
      .enc_res_o(enc_pv_res)
  );

  tb_pv_port #(
      .POOL(POOL),
      .SEED(11)
  ) u_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg),
      .pv_mp_sense_i      (pv_mp_sense),
      .mp_pv_sense_ready_o(mp_pv_sense_ready),
      .pause_i            (pv_arb_pause),
      .cs_mp_pulse_i      (cs_mp_pulse),
      .mp_cs_pulse_ready_o(mp_cs_pulse_ready),
      .mp_cs_pulse_done_o (mp_cs_pulse_done),
      .mp_sense_o         (mp_sense),
      .pulse_en_o         (pulse_en),
      .pulse_active_o     (pulse_active)
  );

  tb_pv_budget #(
      .SEED(5)
  ) u_budget (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_units  (cur_req_units),
      .req_min    (cur_req_min),
      .grant_units(cur_grant_units)
  );

  // Read references of a region: distinct per region so a wrong region shows
  assign ref_pv_codes = '{r2: 6'd40, r1: 6'd22, r0: 6'(pv_ref_region)};

  // Line buffer stand-in
  lb_line_t lb_entry[LB_ENTRIES];

  assign lb_pv_line = lb_entry[pv_lb_rd_entry];

  always @(posedge clk) begin
    if (pv_lb_fill.valid) begin
      lb_entry[pv_lb_fill.entry].data <= pv_lb_fill.data;
      lb_entry[pv_lb_fill.entry].mask <= '1;
    end
  end

  // Decoder stand-in: returns the row's last line for a fill read, plus unrelated host results.
  // Ladder steps below fill_bad_steps decode as uncorrectable (odd and even half in turn) with
  // wrong data, and later steps with fill_status.
  line_t row_data[POOL];
  int fill_status = FILL_CLEAN;
  int fill_bad_steps = 0;
  int dec_noise_pct = 3;
  logic dec_pending;
  longint unsigned dec_due;
  sense_tag_t dec_tag;
  row_t dec_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_res <= '0;
      dec_pending <= 1'b0;
    end else begin
      dec_res <= '0;
      if (pv_mp_sense.valid && mp_pv_sense_ready && pv_mp_sense.tag.src == SRC_JOB) begin
        dec_pending <= 1'b1;
        dec_due <= cycle + cfg.timing.t_sense + 3;
        dec_tag <= pv_mp_sense.tag;
        dec_row <= pv_mp_sense.row;
      end
      if (dec_pending && cycle == dec_due) begin
        int status;
        bit bad_step;
        line_t stored;
        bad_step = int'(dec_tag.step) < fill_bad_steps;
        status   = !bad_step ? fill_status : (dec_tag.step[0] ? FILL_EVEN_UNCORR : FILL_ODD_UNCORR);
        stored   = row_data[u_port.row_index(dec_row)];
        dec_pending <= 1'b0;
        dec_res.valid <= 1'b1;
        dec_res.tag <= dec_tag;
        dec_res.fmt <= dec_tag.fmt;
        dec_res.data <= bad_step ? ~stored : stored;
        dec_res.odd_status <= (status == FILL_ODD_UNCORR) ? HALF_UNCORR
            : ((status == FILL_CORR) ? HALF_CORR : HALF_CLEAN);
        dec_res.even_status <= (status == FILL_EVEN_UNCORR) ? HALF_UNCORR
            : ((status == FILL_CORR) ? HALF_CORR : HALF_CLEAN);
        dec_res.even_bits <= (status == FILL_CORR) ? 3'd2 : 3'd0;
      end else if (int'(dec_below(100)) < dec_noise_pct) begin
        dec_res.valid <= 1'b1;
        dec_res.tag <= '{src: SRC_HOST, slot: 3'(dec_below(8)), fmt: FMT_T2, step: '0};
        dec_res.odd_status <= HALF_UNCORR;
        dec_res.data <= {16{32'(dec_below(32'hffff_ffff))}};
      end
    end
  end

  // Monitors of one job
  int fill_writes;
  line_t fill_data;
  int enc_reqs;
  enc_req_t enc_req_seen;
  enc_req_t enc_first_seen;
  int resid_count;
  resid_event_t resid_seen;
  int result_count;
  job_result_t result_seen;
  int enc_results;
  levels_t enc_levels_seen;
  int done_count;
  job_done_t done_seen;
  int fill_fail_count;
  int write_fail_count;
  int prog_count;
  region_t prog_region;
  int phase_count;
  int fill_sense_count;
  int peak_units;

  // Read references of a ladder step: the region's codes plus the step's signed offsets,
  // saturating at 0 and 63
  function automatic int saturate_code(int code);
    return (code < 0) ? 0 : ((code > 63) ? 63 : code);
  endfunction

  function automatic ref_set_t ladder_refs(ref_set_t base, int step);
    ref_set_t refs;
    int d0;
    int d1;
    int d2;
    refs = base;
    if (step > 0) begin
      d0 = $signed(cfg.ladder[step-1].d0);
      d1 = $signed(cfg.ladder[step-1].d1);
      d2 = $signed(cfg.ladder[step-1].d2);
      refs.r0 = 6'(saturate_code(int'(base.r0) + d0));
      refs.r1 = 6'(saturate_code(int'(base.r1) + d1));
      refs.r2 = 6'(saturate_code(int'(base.r2) + d2));
    end
    return refs;
  endfunction

  function automatic int unsigned weight_of(cfg_t settings, pulse_kind_e kind);
    int unsigned weight;
    unique case (kind)
      PK_RESET: weight = settings.current.reset_weight;
      PK_SET:   weight = settings.current.set_weight;
      default:  weight = settings.current.pset_weight;
    endcase
    return (weight == 0) ? 1 : weight;
  endfunction

  function automatic void clear_monitors();
    fill_writes = 0;
    enc_reqs = 0;
    enc_results = 0;
    done_count = 0;
    fill_fail_count = 0;
    write_fail_count = 0;
    prog_count = 0;
    phase_count = 0;
    fill_sense_count = 0;
    resid_count = 0;
    result_count = 0;
  endfunction

  // Flip flags by the rule of the specification: subblock j is flipped when more of its stuck
  // cells have a wrong even bit than would have one after inverting its even bits
  function automatic flags_t flip_rule(levels_t target, levels_t lo, levels_t hi);
    flags_t flags;
    for (int j = 0; j < FLAGS; j++) begin
      int wrong_now;
      int wrong_flipped;
      wrong_now = 0;
      wrong_flipped = 0;
      for (int c = 32 * j; c < 32 * j + 32; c++) begin
        logic [1:0] t, l, h, seen, t_flipped;
        t = target[2*c+:2];
        l = lo[2*c+:2];
        h = hi[2*c+:2];
        if (l == t && h == t) continue;
        seen = (l != t) ? l : h;
        // Data (odd, even) maps to level {odd, odd ^ even}; the flip inverts the even bit
        t_flipped = {t[1], ~t[0]};
        if ((seen[1] ^ seen[0]) != (t[1] ^ t[0])) wrong_now++;
        if ((seen[1] ^ seen[0]) != (t_flipped[1] ^ t_flipped[0])) wrong_flipped++;
      end
      flags[j] = wrong_now > wrong_flipped;
    end
    return flags;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (pv_lb_fill.valid) begin
        fill_writes++;
        fill_data = pv_lb_fill.data;
      end
      if (pv_enc_req.valid) begin
        enc_reqs++;
        enc_req_seen = pv_enc_req;
        if (enc_reqs == 1) enc_first_seen = pv_enc_req;
      end
      if (pv_resid_event.valid) begin
        resid_count++;
        resid_seen = pv_resid_event;
      end
      if (pv_job_result.valid) begin
        result_count++;
        result_seen = pv_job_result;
      end
      if (enc_pv_res.valid) begin
        enc_results++;
        enc_levels_seen = enc_pv_res.levels;
      end
      if (pv_job_done.valid) begin
        done_count++;
        done_seen = pv_job_done;
      end
      if (pv_fill_fail) fill_fail_count++;
      if (pv_write_fail) write_fail_count++;
      if (pv_ref_prog.valid) begin
        prog_count++;
        prog_region = pv_ref_prog.region;
      end
      if (pv_cs_phase.valid) phase_count++;
      if (pv_mp_sense.valid && mp_pv_sense_ready && pv_mp_sense.tag.src == SRC_JOB) begin
        if (int'(pv_mp_sense.tag.step) != fill_sense_count)
          fail($sformatf("fill read %0d sensed as step %0d", fill_sense_count, pv_mp_sense.tag.step));
        if (pv_mp_sense.refs != ladder_refs(ref_pv_codes, int'(pv_mp_sense.tag.step)))
          fail($sformatf("fill read step %0d without the region's references and that step's offsets",
                         pv_mp_sense.tag.step));
        fill_sense_count++;
      end
      if (pv_arb_done != pv_job_done.valid) fail("macro release apart from job completion");
      // Current drawn by the macro while pulse enable is high
      if (pulse_en) begin
        int unsigned drawn_units;
        drawn_units = $countones(pulse_active.mask) * weight_of(cfg, pulse_active.kind);
        if (drawn_units > peak_units) peak_units = drawn_units;
        if (drawn_units > cur_grant_units) begin
          fail($sformatf("%0d units in flight over grant %0d", drawn_units, cur_grant_units));
        end
      end
    end
  end

  // Expected behaviour of one cell under the program sequence, with the port's fault model
  typedef struct {
    int set_pulses;
    int reset_pulses;
    int pset_pulses;
    int final_level;
  } cell_expect_t;

  function automatic void cell_pulse(inout int level, inout int slow, inout bit over,
                                     input int stuck, input pulse_kind_e kind);
    if (stuck >= 0) begin
      level = stuck;
    end else if (slow > 0) begin
      slow--;
    end else if (kind == PK_RESET) begin
      level = 0;
    end else if (kind == PK_SET) begin
      level = 3;
    end else if (over && level < 2) begin
      level += 2;
      over = 1'b0;
    end else if (level != 3) begin
      level++;
    end
  endfunction

  // A cell at the edge of its band reads one level off on one verify sense (margin -1: the low
  // sense reads one level toward RESET, +1: the high sense one level toward SET)
  function automatic void cell_read(int level, int margin, output int low, output int high);
    low  = (margin < 0 && level > 0) ? level - 1 : level;
    high = (margin > 0 && level < 3) ? level + 1 : level;
  endfunction

  function automatic cell_expect_t expect_cell(int level, int target, int stuck, inout int slow,
                                               inout bit over, input int margin);
    cell_expect_t result;
    int rounds;
    int low;
    int high;
    bit used;
    bit mid;
    result = '{0, 0, 0, 0};
    mid = (target == 1) || (target == 2);

    // SET stage
    rounds = 0;
    forever begin
      cell_read(level, margin, low, high);
      if (rounds >= int'(cfg.pv.set_max) || (low == target && high == target)) break;
      if (!(target == 3 || low == 1 || low == 2 || high == 1 || high == 2)) break;
      cell_pulse(level, slow, over, stuck, PK_SET);
      result.set_pulses++;
      rounds++;
    end

    // RESET stage
    rounds = 0;
    forever begin
      cell_read(level, margin, low, high);
      if (rounds >= int'(cfg.pv.reset_max) || (low == target && high == target)) break;
      if (target == 3 || (low == 0 && high == 0)) break;
      cell_pulse(level, slow, over, stuck, PK_RESET);
      result.reset_pulses++;
      rounds++;
    end

    // Partial-SET steps, with one trip back through RESET after an overshoot
    rounds = 0;
    cell_read(level, margin, low, high);
    used = mid && !(low == target && high == target) && (low > target || high > target);
    forever begin
      bit at;
      bit above;
      cell_read(level, margin, low, high);
      at = (low == target && high == target);
      above = mid && !at && (low > target || high > target);
      if (above && !used && rounds < int'(cfg.pv.pset_max)) begin
        cell_pulse(level, slow, over, stuck, PK_RESET);
        result.reset_pulses++;
        used = 1'b1;
      end else if (mid && !at && !above && rounds < int'(cfg.pv.pset_max)) begin
        cell_pulse(level, slow, over, stuck, PK_PSET);
        result.pset_pulses++;
        rounds++;
      end else begin
        break;
      end
    end
    result.final_level = level;
    return result;
  endfunction

  // Residual wrong bits from the two verify readings, judged by the reading off target
  function automatic void residual(levels_t target, levels_t lo, levels_t hi, fmt_e fmt,
                                   output int odd, output int even);
    odd  = 0;
    even = 0;
    for (int c = 0; c < CELLS; c++) begin
      logic [1:0] t, l, h, seen;
      t = target[2*c+:2];
      l = lo[2*c+:2];
      h = hi[2*c+:2];
      if (l == t && h == t) continue;
      seen = (l != t) ? l : h;
      if (c < ODD_N && seen[1] != t[1]) odd++;
      if ((c < BCH_N_T2 || fmt == FMT_T4) && ((seen[1] ^ seen[0]) != (t[1] ^ t[0]))) even++;
    end
  endfunction

  // Faults placed on a row before a job
  typedef struct {
    int stuck_cells;
    int slow_cells;
    int slow_pulses;
    int over_cells;
    int margin_pct;
    bit stuck_mismatch;
  } faults_t;

  localparam faults_t NO_FAULTS = '{0, 0, 0, 0, 0, 1'b0};

  // Cells stuck with only their even bit wrong, placed after the random ones
  int forced_even_cells[$];

  // Cells that stuck-cell injection may pick
  int stuck_base = 0;
  bit stuck_edge = 1'b0;
  int stuck_span = CELLS;

  int jobs_run = 0;
  int jobs_write_fail = 0;
  int jobs_fill_fail = 0;
  int jobs_partial = 0;
  int cells_exact = 0;
  int flipped_jobs = 0;
  int unsigned checker_failures;

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (!pv_idle || !cs_idle) begin
      @(posedge clk);
      guard++;
      if (guard > JOB_TIMEOUT) begin
        fail("sequencer never became idle");
        return;
      end
    end
  endtask

  task automatic grant_job(lb_idx_t entry, row_t row, region_t region, fmt_e fmt);
    @(negedge clk);
    arb_pv_job = '{
        valid: 1'b1,
        kind: JOB_HOST,
        entry: entry,
        la: la_t'(next_random()),
        xl: '{bank: '0, slot: slot_t'(row), row: row, region: region, fmt: fmt, retired: 1'b0},
        src: '0,
        rewrite_all: 1'b0,
        migrating: 1'b0
    };
    @(negedge clk);
    arb_pv_job = '0;
  endtask

  // Jobs are run by one process that takes them in turn. Verilator inlines a task at every call,
  // and this one is called from dozens of places, so the callers only hand the job over.
  typedef struct {
    string name;
    int pool;
    bit partial;
    int fill_result;
    fmt_e fmt;
    faults_t faults;
  } job_request_t;

  job_request_t job_request;
  bit job_requested = 1'b0;
  bit job_finished = 1'b0;

  task automatic run_job(string name, int pool, bit partial, int fill_result, fmt_e fmt,
                         faults_t faults);
    job_request = '{name, pool, partial, fill_result, fmt, faults};
    job_requested = 1'b1;
    wait (job_finished);
    job_finished = 1'b0;
  endtask

  initial begin
    forever begin
      wait (job_requested);
      job_requested = 1'b0;
      do_job(job_request.name, job_request.pool, job_request.partial, job_request.fill_result,
             job_request.fmt, job_request.faults);
      job_finished = 1'b1;
    end
  end

  task automatic do_job(string name, int pool, bit partial, int fill_result, fmt_e fmt,
                        faults_t faults);
    line_t data;
    byte_mask_t mask;
    line_t merged;
    levels_t target;
    levels_t start_levels;
    levels_t start_lo;
    levels_t start_hi;
    levels_t end_lo;
    levels_t end_hi;
    lb_idx_t entry;
    region_t region;
    row_t row;
    int start_slow[CELLS];
    bit start_over[CELLS];
    int start_margin[CELLS];
    int odd = 0;
    int even = 0;
    bit fill_fails;
    int fill_senses;
    bit expect_write_fail;
    bit expect_slverr;
    int guard;
    int before_errors;
    longint unsigned job_start_cycle;
    int job_cycles;
    cell_expect_t first_pass[CELLS];
    int slow_left[CELLS];
    bit over_left[CELLS];
    levels_t first_lo;
    levels_t first_hi;
    flags_t expect_flags;
    levels_t final_target;

    before_errors = errors;
    row = u_port.pool_row[pool];
    entry = lb_idx_t'(below(LB_ENTRIES));
    region = region_t'(below(REGIONS));
    for (int w = 0; w < LINE_BITS / 32; w++) data[32*w+:32] = 32'(next_random());
    mask = '1;
    if (partial) begin
      for (int k = 0; k < LINE_BYTES; k++) mask[k] = (below(3) == 0);
      if (mask == '1) mask[below(LINE_BYTES)] = 1'b0;
    end
    for (int k = 0; k < LINE_BYTES; k++) begin
      merged[8*k+:8] = mask[k] ? data[8*k+:8] : row_data[pool][8*k+:8];
    end
    fill_fails = partial && (fill_result == FILL_ODD_UNCORR || fill_result == FILL_EVEN_UNCORR
        || fill_bad_steps > int'(cfg.ladder_steps));
    fill_senses = !partial ? 0 : (fill_fails ? int'(cfg.ladder_steps) + 1 : fill_bad_steps + 1);
    lzf_ref_encode(merged, 8'h00, fmt, target);

    // Faults on the row, placed against the coming targets
    u_port.clear_faults(pool);
    if (faults.margin_pct == 0) begin
      for (int c = 0; c < CELLS; c++) u_port.margin[pool][c] = 0;
    end
    for (int n = 0; n < faults.stuck_cells; n++) begin
      int c;
      int level;
      c = stuck_base + below(stuck_span);
      level = below(4);
      if (faults.stuck_mismatch && level == int'(target[2*c+:2])) level = (level + 1) % 4;
      u_port.stuck[pool][c]  = level;
      u_port.level[pool][c]  = 2'(level);
      // In guard-band runs a stuck cell may also sit at the edge of its band
      u_port.margin[pool][c] = (faults.margin_pct == 0 && !stuck_edge) ? 0 : int'(below(3)) - 1;
    end
    foreach (forced_even_cells[n]) begin
      int c;
      int level;
      c = forced_even_cells[n];
      level = int'(target[2*c+:2]) ^ 1;
      u_port.stuck[pool][c]  = level;
      u_port.level[pool][c]  = 2'(level);
      u_port.margin[pool][c] = 0;
    end
    for (int n = 0; n < faults.slow_cells; n++) begin
      int c;
      c = below(CELLS);
      if (u_port.stuck[pool][c] < 0) u_port.slow[pool][c] = faults.slow_pulses;
    end
    for (int n = 0; n < faults.over_cells; n++) begin
      int c;
      c = below(CELLS);
      if (u_port.stuck[pool][c] < 0) u_port.overshoot[pool][c] = 1'b1;
    end
    u_port.margin_pct = faults.margin_pct;

    for (int c = 0; c < CELLS; c++) begin
      start_levels[2*c+:2] = u_port.level[pool][c];
      start_slow[c] = u_port.slow[pool][c];
      start_over[c] = u_port.overshoot[pool][c];
      start_margin[c] = u_port.margin[pool][c];
    end
    start_lo = u_port.read_row(pool, cfg.verify_lo);
    start_hi = u_port.read_row(pool, cfg.verify_hi);

    lb_entry[entry] = '{mask: mask, data: data};
    fill_status = fill_result;
    u_port.clear_job_counts();
    clear_monitors();
    peak_units = 0;
    wait_idle();
    grant_job(entry, row, region, fmt);
    job_start_cycle = cycle;

    guard = 0;
    while (done_count == 0 && guard < JOB_TIMEOUT) begin
      @(posedge clk);
      guard++;
    end
    if (done_count == 0) begin
      fail($sformatf("%s: job did not complete", name));
      return;
    end
    job_cycles = int'(cycle - job_start_cycle);
    repeat (2) @(posedge clk);

    // Completion
    if (done_count != 1) fail($sformatf("%s: %0d completions", name, done_count));
    if (done_seen.entry != entry)
      fail($sformatf("%s: completion for entry %0d", name, done_seen.entry));
    if (fill_sense_count != fill_senses)
      fail($sformatf("%s: %0d fill reads, expected %0d", name, fill_sense_count, fill_senses));

    if (fill_fails) begin
      jobs_fill_fail++;
      if (!done_seen.slverr) fail($sformatf("%s: fill failure completed without SLVERR", name));
      if (fill_fail_count != 1) fail($sformatf("%s: fill failure not reported", name));
      if (fill_writes != 0 || enc_reqs != 0)
        fail($sformatf("%s: line written after a failed fill", name));
      if (u_port.pulse_events != 0) fail($sformatf("%s: array pulsed after a failed fill", name));
      if (prog_count != 0) fail($sformatf("%s: program count after a failed fill", name));
      if (result_count != 1 || result_seen.programmed || result_seen.write_fail || resid_count != 0)
        fail($sformatf("%s: job result of a failed fill wrong", name));
    end else begin
      if (partial) begin
        jobs_partial++;
        if (fill_writes != 1 || fill_data != merged) fail($sformatf("%s: fill write wrong", name));
      end else if (fill_writes != 0) begin
        fail($sformatf("%s: fill write for a full entry", name));
      end
      if (fill_fail_count != 0) fail($sformatf("%s: fill failure reported", name));

      // Array against the per-cell expectation: the first write, the flip choice from its
      // expected last verify, and the second write from there
      expect_flags = '0;
      final_target = target;
      if (faults.margin_pct == 0) begin
        for (int c = 0; c < CELLS; c++) begin
          int low;
          int high;
          slow_left[c] = start_slow[c];
          over_left[c] = start_over[c];
          first_pass[c] = expect_cell(int'(start_levels[2*c+:2]), int'(target[2*c+:2]),
                                      u_port.stuck[pool][c], slow_left[c], over_left[c],
                                      start_margin[c]);
          cell_read(first_pass[c].final_level, start_margin[c], low, high);
          first_lo[2*c+:2] = 2'(low);
          first_hi[2*c+:2] = 2'(high);
        end
        expect_flags = flip_rule(target, first_lo, first_hi);
      end else if (enc_reqs == 2) begin
        // Guard-band faults are random per sense, so the flip checker judges the choice here
        expect_flags = enc_req_seen.flags;
      end
      if (expect_flags != '0) begin
        lzf_ref_encode(merged, expect_flags, fmt, final_target);
        flipped_jobs++;
      end

      if (enc_reqs != ((expect_flags != '0) ? 2 : 1) || enc_first_seen.data != merged
          || enc_first_seen.fmt != fmt || enc_first_seen.flags != '0
          || (enc_reqs == 2 && (enc_req_seen.data != merged || enc_req_seen.flags != expect_flags
          || enc_req_seen.fmt != fmt))) begin
        fail($sformatf("%s: %0d encode requests, last flags %h, expected flags %h", name, enc_reqs,
                       enc_req_seen.flags, expect_flags));
      end
      if (enc_levels_seen != final_target)
        fail($sformatf("%s: encoder levels differ from the reference", name));
      if (prog_count != 1 || prog_region != region)
        fail($sformatf("%s: program count wrong", name));

      for (int c = 0; c < CELLS; c++) begin
        int t;
        int got_level;
        t = int'(final_target[2*c+:2]);
        got_level = int'(u_port.level[pool][c]);
        if (expect_flags == '0 && start_lo[2*c+:2] == target[2*c+:2]
            && start_hi[2*c+:2] == target[2*c+:2]) begin
          if (u_port.pulses[0][c] + u_port.pulses[1][c] + u_port.pulses[2][c] != 0) begin
            fail($sformatf("%s: cell %0d pulsed although it read at its target", name, c));
          end
        end
        if (faults.margin_pct == 0) begin
          cell_expect_t expected;
          expected = first_pass[c];
          if (expect_flags != '0) begin
            cell_expect_t second;
            second = expect_cell(first_pass[c].final_level, t, u_port.stuck[pool][c],
                                 slow_left[c], over_left[c], start_margin[c]);
            expected.set_pulses += second.set_pulses;
            expected.reset_pulses += second.reset_pulses;
            expected.pset_pulses += second.pset_pulses;
            expected.final_level = second.final_level;
          end
          if (expected.set_pulses != u_port.pulses[PK_SET][c]
              || expected.reset_pulses != u_port.pulses[PK_RESET][c]
              || expected.pset_pulses != u_port.pulses[PK_PSET][c]
              || expected.final_level != got_level) begin
            fail($sformatf(
                 "%s: cell %0d (start %0d target %0d stuck %0d slow %0d over %0d) pulses S%0d R%0d P%0d level %0d, expected S%0d R%0d P%0d level %0d",
                 name,
                 c,
                 start_levels[2*c+:2],
                 t,
                 u_port.stuck[pool][c],
                 start_slow[c],
                 start_over[c],
                 u_port.pulses[PK_SET][c],
                 u_port.pulses[PK_RESET][c],
                 u_port.pulses[PK_PSET][c],
                 got_level,
                 expected.set_pulses,
                 expected.reset_pulses,
                 expected.pset_pulses,
                 expected.final_level
                 ));
          end else begin
            cells_exact++;
          end
        end else begin
          int writes;
          writes = (expect_flags != '0) ? 2 : 1;
          if (u_port.pulses[PK_SET][c] > writes * int'(cfg.pv.set_max)
              || u_port.pulses[PK_PSET][c] > writes * int'(cfg.pv.pset_max)
              || u_port.pulses[PK_RESET][c] > writes * (int'(cfg.pv.reset_max) + 1)) begin
            fail($sformatf("%s: cell %0d over a pulse limit", name, c));
          end
          if (u_port.stuck[pool][c] < 0 && start_slow[c] == 0 && !start_over[c] && !u_port.margin_hit[c]
              && (u_port.read_level(
                  pool, c, cfg.verify_lo
              ) != 2'(t) || u_port.read_level(
                  pool, c, cfg.verify_hi
              ) != 2'(t))) begin
            fail($sformatf("%s: healthy cell %0d off target", name, c));
          end
        end
      end

      // Residual stuck cells against what the code corrects
      end_lo = u_port.read_row(pool, cfg.verify_lo);
      end_hi = u_port.read_row(pool, cfg.verify_hi);
      residual(final_target, end_lo, end_hi, fmt, odd, even);
      expect_slverr = (odd > 1) || (even > ((fmt == FMT_T4) ? 4 : 2));
      expect_write_fail = (odd > int'(cfg.pv.retire_odd)) || (even > int'(cfg.pv.retire_even));
      if (done_seen.slverr != expect_slverr || write_fail_count != int'(expect_write_fail)) begin
        fail($sformatf(
             "%s: residual odd %0d even %0d, write fail %0d slverr %0d",
             name,
             odd,
             even,
             write_fail_count,
             done_seen.slverr
             ));
      end
      // The residual counts themselves, which later feed retirement and logging
      if (int'(u_pv_seq.odd_residual) != odd || int'(u_pv_seq.even_residual) != even) begin
        fail($sformatf(
             "%s: residual counts %0d/%0d, expected %0d/%0d",
             name,
             u_pv_seq.odd_residual,
             u_pv_seq.even_residual,
             odd,
             even
             ));
      end
      // Residual log entry and job result of the done cycle
      if ((odd != 0 || even != 0) != (resid_count == 1) || resid_count > 1
          || (resid_count == 1 && (int'(resid_seen.odd_count) != odd
          || int'(resid_seen.even_count) != even || resid_seen.flips != expect_flags))) begin
        fail($sformatf("%s: %0d residual events (odd %0d even %0d flips %h), expected %0d/%0d flips %h",
                       name, resid_count, resid_seen.odd_count, resid_seen.even_count,
                       resid_seen.flips, odd, even, expect_flags));
      end
      if (result_count != 1 || result_seen.kind != JOB_HOST || !result_seen.programmed
          || result_seen.spares != '0 || result_seen.write_fail != expect_write_fail
          || result_seen.slot != slot_t'(row) || result_seen.src_uncorr || result_seen.saved) begin
        fail($sformatf("%s: job result wrong", name));
      end
      if (expect_write_fail) jobs_write_fail++;
      row_data[pool] = merged;
    end
    jobs_run++;
    $display(
        "%s: %s row %0d fmt %0d cycles %0d phases %0d pulses %0d senses %0d fill reads %0d residual %0d/%0d slverr %0d peak units %0d%s",
        (errors == before_errors) ? "ok  " : "FAIL", name, row, fmt, job_cycles, phase_count,
        u_port.pulse_events, u_port.sense_events, fill_sense_count, odd, even, done_seen.slverr,
        peak_units, fill_fails ? " (fill failed)" : "");
  endtask

  // Scheduler alone, on random phases and grants
  pulse_cmd_t solo_phase = '0;
  logic solo_phase_done;
  pulse_cmd_t solo_pulse;
  logic solo_pulse_ready;
  logic solo_pulse_done;
  units_t solo_req_units;
  units_t solo_req_min;
  units_t solo_grant_units;
  logic solo_idle;
  logic solo_pulse_en;
  pulse_cmd_t solo_pulse_active;
  sense_res_t solo_sense_unused;
  logic solo_sense_ready_unused;
  cs_pause_t solo_pause_unused;

  lzf_cur_sched u_solo (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg_solo),
      .pv_cs_phase_i      (solo_phase),
      .cs_pv_phase_done_o (solo_phase_done),
      .cs_mp_pulse_o      (solo_pulse),
      .mp_cs_pulse_ready_i(solo_pulse_ready),
      .mp_cs_pulse_done_i (solo_pulse_done),
      .cs_pv_pause_o      (solo_pause_unused),
      .cur_req_units      (solo_req_units),
      .cur_req_min        (solo_req_min),
      .cur_grant_units    (solo_grant_units),
      .cs_idle_o          (solo_idle)
  );

  tb_pv_port #(
      .POOL(POOL),
      .SEED(23)
  ) u_solo_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_i              (cfg_solo),
      .pv_mp_sense_i      ('0),
      .mp_pv_sense_ready_o(solo_sense_ready_unused),
      .pause_i            ('0),
      .cs_mp_pulse_i      (solo_pulse),
      .mp_cs_pulse_ready_o(solo_pulse_ready),
      .mp_cs_pulse_done_o (solo_pulse_done),
      .mp_sense_o         (solo_sense_unused),
      .pulse_en_o         (solo_pulse_en),
      .pulse_active_o     (solo_pulse_active)
  );

  tb_pv_budget #(
      .SEED(9)
  ) u_solo_budget (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_units  (solo_req_units),
      .req_min    (solo_req_min),
      .grant_units(solo_grant_units)
  );

  // The same drawn_units on the macro port and the C macro and budget models
  logic real_start = 1'b0;
  logic real_done;
  int   real_errors;

  tb_pv_real #(
      .SEED(3)
  ) u_real (
      .clk     (clk),
      .rst_n   (rst_n),
      .start_i (real_start),
      .done_o  (real_done),
      .errors_o(real_errors)
  );

  // Sequencer and scheduler with two banks
  logic dual_start = 1'b0;
  logic dual_done;
  int   dual_errors;

  tb_pv_dual #(
      .SEED(5)
  ) u_dual (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg_i   (cfg),
      .start_i (dual_start),
      .done_o  (dual_done),
      .errors_o(dual_errors)
  );

  cell_mask_t solo_pulsed;
  bank_t solo_bank;
  int solo_bank_errors = 0;
  int solo_bank1_groups = 0;
  int solo_overlaps = 0;
  int solo_groups = 0;
  int solo_phases_done = 0;
  int solo_peak_units = 0;
  bit solo_running = 1'b0;

  always @(posedge clk) begin
    if (rst_n && solo_running) begin
      if (solo_pulse.valid && solo_pulse_ready) begin
        if ((solo_pulse.mask & solo_pulsed) != '0) solo_overlaps++;
        solo_pulsed = solo_pulsed | solo_pulse.mask;
        solo_groups++;
        // Phases go to either bank, and every group must stay in its phase's bank
        if (solo_pulse.bank != solo_bank) solo_bank_errors++;
        if (solo_pulse.bank == 1'b1) solo_bank1_groups++;
      end
      if (solo_pulse_en) begin
        int unsigned drawn_units;
        drawn_units = $countones(solo_pulse_active.mask) *
            weight_of(cfg_solo, solo_pulse_active.kind);
        if (drawn_units > solo_peak_units) solo_peak_units = drawn_units;
        if (drawn_units > solo_grant_units) begin
          fail($sformatf("solo: %0d units in flight over grant %0d", drawn_units, solo_grant_units
               ));
        end
      end
    end
  end

  task automatic run_solo();
    for (int n = 0; n < SOLO_PHASES; n++) begin
      cell_mask_t mask;
      int density;
      int guard;
      pulse_kind_e kind;

      // Settings change only between phases
      cfg_solo.current.reset_weight = units_t'(1 + solo_below(12));
      cfg_solo.current.set_weight = units_t'(solo_below(6));
      cfg_solo.current.pset_weight = units_t'(1 + solo_below(3));
      cfg_solo.current.max_request =
          units_t'((n % 7 == 0) ? 1 + solo_below(8) : 8 + solo_below(248));
      cfg_solo.timing.t_reset = 8'(1 + solo_below(4));
      cfg_solo.timing.t_set = 8'(1 + solo_below(6));
      cfg_solo.timing.t_pset = 8'(1 + solo_below(3));
      u_solo_budget.policy = solo_below(3);
      u_solo_budget.grant_pct = 10 + solo_below(90);
      u_solo_port.ready_stall_pct = solo_below(60);
      kind = pulse_kind_e'(solo_below(3));
      density = solo_below(6);
      for (int c = 0; c < CELLS; c++) begin
        unique case (density)
          0: mask[c] = 1'b1;
          1: mask[c] = (solo_below(2) == 0);
          2: mask[c] = (solo_below(40) == 0);
          3: mask[c] = (c == (n * 37) % CELLS);
          4: mask[c] = (c >= 280) || (c < 3);
          default: mask[c] = (solo_below(8) != 0);
        endcase
      end
      if (mask == '0) mask[n%CELLS] = 1'b1;
      solo_pulsed = '0;
      solo_bank = bank_t'(solo_below(2));
      @(negedge clk);
      solo_phase = '{
          valid: 1'b1,
          bank: solo_bank,
          row: u_solo_port.pool_row[n%POOL],
          kind: kind,
          mask: mask
      };
      @(negedge clk);
      solo_phase = '0;
      guard = 0;
      while (!solo_phase_done && guard < PHASE_TIMEOUT) begin
        @(posedge clk);
        guard++;
      end
      if (!solo_phase_done) begin
        fail($sformatf("solo: phase %0d did not complete", n));
        return;
      end
      solo_phases_done++;
      @(posedge clk);
      if (solo_pulsed != mask) fail($sformatf("solo: phase %0d not covered exactly", n));
    end
  endtask

  // Settings
  function automatic cfg_t default_cfg();
    cfg_t settings;
    settings = '0;
    settings.timing = '{
        t_sense: 4'd8,
        t_reset: 8'd4,
        t_set: 8'd24,
        t_pset: 8'd8,
        t_pwrup: 8'd16
    };
    settings.pv = '{
        set_max: 4'd4,
        reset_max: 4'd4,
        pset_max: 4'd8,
        retire_odd: 3'd0,
        retire_even: 3'd1
    };
    settings.current = '{
        reset_weight: 8'd4,
        set_weight: 8'd2,
        pset_weight: 8'd1,
        max_request: 8'd128
    };
    settings.verify_lo = '{r2: 6'd38, r1: 6'd21, r0: 6'd16};
    settings.verify_hi = '{r2: 6'd42, r1: 6'd23, r0: 6'd18};
    settings.host_en = 1'b1;
    return settings;
  endfunction

  // Reset in the middle of a pulse: request and pulse command must fall with it
  task automatic reset_mid_pulse();
    int guard;
    lb_idx_t entry;
    line_t data;
    for (int w = 0; w < LINE_BITS / 32; w++) data[32*w+:32] = 32'(next_random());
    entry = 2'd1;
    lb_entry[entry] = '{mask: '1, data: data};
    u_port.clear_faults(2);
    u_port.margin_pct = 0;
    fill_status = FILL_CLEAN;
    wait_idle();
    grant_job(entry, u_port.pool_row[2], 5'd3, FMT_T4);
    guard = 0;
    while (!pulse_en && guard < JOB_TIMEOUT) begin
      @(posedge clk);
      guard++;
    end
    if (!pulse_en) begin
      fail("reset test: no pulse started");
      return;
    end
    repeat (2) @(posedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    if (cur_req_units != '0 || cur_req_min != '0 || cs_mp_pulse.valid || pv_cs_phase.valid
        || pv_mp_sense.valid || pv_job_done.valid || !pv_idle) begin
      fail("reset test: request, command or completion held in reset");
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    // A job offered in the first cycle after reset must be taken
    if (!pv_idle || !cs_idle) fail("reset test: not idle in the first cycle after reset");
    $display("ok  : reset in mid-pulse cleared request and pulse command");
  endtask

  // A job that waits for its current grant is at a pause point and says so, because the arbiter
  // then lends the macro whatever its count. The first cycle of a request is left out, since the
  // scheduler raises it one cycle before it starts to wait.
  bit grant_wait_watch = 1'b0;
  bit grant_wait_before = 1'b0;
  int grant_wait_cycles = 0;
  int grant_wait_missed = 0;

  always @(posedge clk) begin
    if (grant_wait_watch && rst_n && grant_wait_before && pv_arb_pause.point
        && cur_req_units != '0 && cur_grant_units == '0) begin
      grant_wait_cycles++;
      if (!pv_arb_pause.current_wait) grant_wait_missed++;
    end
    grant_wait_before <= rst_n && cur_req_units != '0 && cur_grant_units == '0;
  end

  task automatic test_grant_wait_pause();
    int policy = u_budget.policy;
    int grant_pct = u_budget.grant_pct;
    u_budget.policy = 1;
    u_budget.grant_pct = 4;
    u_port.lend_pct = 30;
    grant_wait_watch = 1'b1;
    for (int n = 0; n < 4; n++) begin
      run_job($sformatf("grant wait %0d", n), n, n % 2 == 1, FILL_CLEAN, fmt_e'(n % 2),
              '{n, 0, 0, 10, 0, 1'b0});
    end
    grant_wait_watch = 1'b0;
    u_port.lend_pct = 0;
    u_budget.policy = policy;
    u_budget.grant_pct = grant_pct;
    if (grant_wait_cycles == 0) fail("grant wait: no cycle waiting for current at a pause point");
    if (grant_wait_missed != 0) begin
      fail($sformatf("grant wait: %0d of %0d cycles waiting for current not shown as a current wait",
                     grant_wait_missed, grant_wait_cycles));
    end
    $display("ok  : grant waits at pause points %0d cycles, each shown as a current wait",
             grant_wait_cycles);
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng = 32'(seed) * 32'd2246822519 + 32'd3266489917;
    rng_solo = rng ^ 32'h5bd1_e995;
    rng_dec = rng ^ 32'h1b87_3593;
    cfg = default_cfg();
    cfg_solo = default_cfg();
    for (int p = 0; p < POOL; p++) begin
      for (int w = 0; w < LINE_BITS / 32; w++) row_data[p][32*w+:32] = 32'(next_random());
    end
    for (int e = 0; e < LB_ENTRIES; e++) lb_entry[e] = '0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    fork
      begin
        solo_running = 1'b1;
        run_solo();
        solo_running = 1'b0;
      end
      begin
        // Clean full lines, then the same rows again so most cells already read at target
        for (int n = 0; n < 6; n++) begin
          run_job($sformatf("full %0d", n), n % POOL, 1'b0, FILL_CLEAN, fmt_e'(n % 2), NO_FAULTS);
        end
        for (int n = 0; n < 4; n++) begin
          run_job($sformatf("rewrite %0d", n), n % POOL, 1'b0, FILL_CLEAN, fmt_e'(n % 2),
                  NO_FAULTS);
        end

        // Partial lines, fills that correct and fills that fail
        u_budget.policy = 1;
        for (int n = 0; n < 6; n++) begin
          run_job($sformatf("partial %0d", n), (n + 3) % POOL, 1'b1,
                  (n % 2 == 0) ? FILL_CLEAN : FILL_CORR, fmt_e'(n % 2), NO_FAULTS);
        end
        run_job("fill odd uncorr", 4, 1'b1, FILL_ODD_UNCORR, FMT_T2, NO_FAULTS);
        run_job("fill even uncorr", 5, 1'b1, FILL_EVEN_UNCORR, FMT_T4, NO_FAULTS);
        run_job("after fill fail", 5, 1'b1, FILL_CLEAN, FMT_T4, NO_FAULTS);

        // Fill reads up the retry ladder: correct at each step, exhausted, uncorrectable at every
        // step, and no retry with LADDER_STEPS at 0. The third step saturates every code.
        fill_bad_steps = 1;
        run_job("no ladder", 6, 1'b1, FILL_CLEAN, FMT_T2, NO_FAULTS);
        cfg.ladder_steps = 4'd3;
        cfg.ladder[0] = '{d2: -6'sd2, d1: 6'sd1, d0: -6'sd1};
        cfg.ladder[1] = '{d2: 6'sd3, d1: -6'sd4, d0: 6'sd2};
        cfg.ladder[2] = '{d2: 6'sd31, d1: -6'sd32, d0: -6'sd32};
        for (int n = 1; n <= 4; n++) begin
          fill_bad_steps = n;
          run_job($sformatf("ladder bad steps %0d", n), n, 1'b1, (n == 2) ? FILL_CORR : FILL_CLEAN,
                  fmt_e'(n % 2), NO_FAULTS);
        end
        fill_bad_steps = 0;
        run_job("ladder odd uncorr", 7, 1'b1, FILL_ODD_UNCORR, FMT_T4, NO_FAULTS);
        fill_bad_steps = 2;
        run_job("ladder even uncorr", 0, 1'b1, FILL_EVEN_UNCORR, FMT_T2, NO_FAULTS);
        run_job("ladder full entry", 1, 1'b0, FILL_CLEAN, FMT_T4, NO_FAULTS);
        cfg.ladder_steps = 4'd8;
        for (int k = 3; k < LADDER_STEPS_MAX; k++) begin
          cfg.ladder[k] = '{d2: 6'(k), d1: 6'(-k), d0: 6'(2 * k)};
        end
        fill_bad_steps = 8;
        run_job("ladder eight steps", 2, 1'b1, FILL_CLEAN, FMT_T4, NO_FAULTS);
        fill_bad_steps = 9;
        run_job("ladder eight exhausted", 3, 1'b1, FILL_CLEAN, FMT_T2, NO_FAULTS);
        fill_bad_steps = 0;
        cfg.ladder_steps = 4'd0;

        // Stuck cells at every level: one (within the code), then many (write failure)
        for (int n = 0; n < 4; n++) begin
          run_job($sformatf("stuck one %0d", n), n, 1'b0, FILL_CLEAN, fmt_e'(n % 2),
                  '{1, 0, 0, 0, 0, 1'b1});
        end
        run_job("stuck many t2", 6, 1'b0, FILL_CLEAN, FMT_T2, '{12, 0, 0, 0, 0, 1'b1});
        run_job("stuck many t4", 7, 1'b0, FILL_CLEAN, FMT_T4, '{12, 0, 0, 0, 0, 1'b1});
        run_job("stuck random", 1, 1'b0, FILL_CLEAN, FMT_T4, '{6, 0, 0, 0, 0, 1'b0});

        // Stuck cells past the t=2 code length count only for their odd bits (pad cells not at all)
        stuck_base = BCH_N_T2;
        stuck_span = CELLS - BCH_N_T2;
        run_job("stuck beyond t2", 2, 1'b0, FILL_CLEAN, FMT_T2, '{24, 0, 0, 0, 0, 1'b1});
        run_job("stuck beyond t2 at t4", 3, 1'b0, FILL_CLEAN, FMT_T4, '{10, 0, 0, 0, 0, 1'b1});
        stuck_base = 0;
        stuck_span = CELLS;

        // At t=2 the even bit of cell 274 is pad: with two even residuals in data cells the
        // write is still within the code, whatever cell 274 holds
        forced_even_cells = '{10, 40, BCH_N_T2};
        run_job("pad even bit at t2", 4, 1'b0, FILL_CLEAN, FMT_T2, NO_FAULTS);
        forced_even_cells = '{};

        // Stuck cells at the edge of a band, read differently by the two verify senses
        stuck_edge = 1'b1;
        for (int n = 0; n < 6; n++) begin
          run_job($sformatf("stuck edge %0d", n), n, 1'b0, FILL_CLEAN, fmt_e'(n % 2),
                  '{1 + n / 2, 0, 0, 0, 0, 1'b0});
        end
        run_job("stuck edge many", 6, 1'b0, FILL_CLEAN, FMT_T4, '{16, 0, 0, 0, 0, 1'b0});
        stuck_edge = 1'b0;

        // Verify-limit exhaustion and slow cells that make it within the limit
        run_job("slow within limit", 2, 1'b0, FILL_CLEAN, FMT_T2, '{0, 20, 2, 0, 0, 1'b0});
        run_job("slow past limit", 3, 1'b0, FILL_CLEAN, FMT_T2, '{0, 20, 9, 0, 0, 1'b0});

        // Overshoot of partial-SET steps
        run_job("overshoot", 0, 1'b0, FILL_CLEAN, FMT_T4, '{0, 0, 0, 60, 0, 1'b0});
        run_job("overshoot and stuck", 1, 1'b0, FILL_CLEAN, FMT_T2, '{3, 0, 0, 60, 0, 1'b0});

        // Small limits
        cfg.pv = '{
            set_max: 4'd1,
            reset_max: 4'd1,
            pset_max: 4'd1,
            retire_odd: 3'd0,
            retire_even: 3'd1
        };
        run_job("limits one", 4, 1'b0, FILL_CLEAN, FMT_T2, '{2, 10, 1, 30, 0, 1'b0});
        cfg.pv = '{
            set_max: 4'd2,
            reset_max: 4'd3,
            pset_max: 4'd2,
            retire_odd: 3'd0,
            retire_even: 3'd1
        };
        run_job("limits two", 5, 1'b0, FILL_CLEAN, FMT_T4, '{2, 10, 1, 30, 0, 1'b0});
        cfg.pv = '{
            set_max: 4'd4,
            reset_max: 4'd4,
            pset_max: 4'd8,
            retire_odd: 3'd0,
            retire_even: 3'd1
        };

        // Guard-band readings that disagree between the two verify senses
        for (int n = 0; n < 4; n++) begin
          run_job($sformatf("margin %0d", n), n + 4, n % 2 == 1, FILL_CLEAN, fmt_e'(n % 2),
                  '{n + 1, 0, 0, 10, 8, 1'b0});
        end

        // Current settings: weights, a small request cap and grants at the minimum
        cfg.current = '{
            reset_weight: 8'd7,
            set_weight: 8'd3,
            pset_weight: 8'd2,
            max_request: 8'd20
        };
        u_budget.policy = 2;
        run_job("grant minimum", 6, 1'b0, FILL_CLEAN, FMT_T2, NO_FAULTS);
        cfg.current = '{
            reset_weight: 8'd0,
            set_weight: 8'd255,
            pset_weight: 8'd1,
            max_request: 8'd3
        };
        u_budget.policy = 1;
        run_job("cap below weight", 7, 1'b0, FILL_CLEAN, FMT_T4, NO_FAULTS);
        cfg.current = '{
            reset_weight: 8'd4,
            set_weight: 8'd2,
            pset_weight: 8'd1,
            max_request: 8'd255
        };
        u_budget.policy = 0;
        run_job("cap wide", 0, 1'b1, FILL_CLEAN, FMT_T2, NO_FAULTS);
        cfg.current = '{
            reset_weight: 8'd4,
            set_weight: 8'd2,
            pset_weight: 8'd1,
            max_request: 8'd128
        };

        // Reads lent at pause points: the job's state is held, so its outcome is the same
        u_port.lend_pct = 40;
        for (int n = 0; n < 4; n++) begin
          run_job($sformatf("lent %0d", n), n + 2, n % 2 == 1, FILL_CLEAN, fmt_e'(n % 2),
                  '{n, 10, 1, 20, 0, 1'b0});
        end
        u_port.lend_pct = 0;

        // Random mix
        for (int n = 0; n < 10; n++) begin
          u_budget.policy = below(3);
          u_port.ready_stall_pct = below(70);
          u_port.lend_pct = below(50);
          cfg.ladder_steps = 4'(below(3));
          fill_bad_steps = below(4);
          run_job($sformatf("mix %0d", n), below(POOL), below(2) == 1, below(4), fmt_e'(below(2)),
                  '{below(4), below(4), below(6), below(20), 0, 1'b0});
        end
        cfg.ladder_steps = 4'd0;
        fill_bad_steps = 0;
        u_port.lend_pct = 0;
      end
    join

    // Reset in mid-pulse, then a job right after it
    reset_mid_pulse();
    u_port.clear_faults(2);
    run_job("after reset", 2, 1'b0, FILL_CLEAN, FMT_T4, NO_FAULTS);
    test_grant_wait_pause();

    real_start = 1'b1;
    dual_start = 1'b1;
    wait (real_done && dual_done);
    errors += real_errors + dual_errors;

    $display(
        "jobs %0d (partial %0d, fill failures %0d, write failures %0d, second writes %0d), cells checked exactly %0d",
        jobs_run, jobs_partial, jobs_fill_fail, jobs_write_fail, flipped_jobs, cells_exact);
    $display("reads lent at pause points %0d", u_port.lent_reads);
    if (u_port.lent_reads == 0) fail("no read lent at a pause point");
    $display("scheduler alone: phases %0d, groups %0d, overlaps %0d, peak units %0d",
             solo_phases_done, solo_groups, solo_overlaps, solo_peak_units);
    if (solo_phases_done != SOLO_PHASES) fail("scheduler alone: phases missing");
    if (solo_overlaps != 0) fail("scheduler alone: a cell pulsed twice in one phase");
    if (solo_bank_errors != 0) fail("scheduler alone: a pulse group left its phase's bank");
    if (solo_bank1_groups == 0) fail("scheduler alone: no group in bank 1");
    checker_failures = u_pv_seq.u_lzf_pv_chk.failures + u_pv_seq.u_flip_eng.u_lzf_flip_chk.failures
        + u_real.u_pv_seq.u_flip_eng.u_lzf_flip_chk.failures + u_cur_sched.u_lzf_cur_chk.failures
        + u_solo.u_lzf_cur_chk.failures + u_real.u_pv_seq.u_lzf_pv_chk.failures
        + u_real.u_cur_sched.u_lzf_cur_chk.failures + u_dual.u_pv_seq.u_lzf_pv_chk.failures
        + u_dual.u_pv_seq.u_flip_eng.u_lzf_flip_chk.failures
        + u_dual.u_cur_sched.u_lzf_cur_chk.failures;
    $display("checker failures %0d", checker_failures);
    if (errors == 0 && checker_failures == 0) begin
      $display("PASS tb_pv");
      $finish;
    end else begin
      $display("FAIL tb_pv: %0d testbench errors, %0d checker failures", errors, checker_failures);
      $fatal(1, "tb_pv failed");
    end
  end

  // Watchdog
  localparam longint unsigned WATCHDOG_CYCLES = 5_000_000;

  always @(posedge clk) begin
    if (cycle == WATCHDOG_CYCLES) begin
      $display("FAIL tb_pv: watchdog");
      $fatal(1, "watchdog");
    end
  end

endmodule
