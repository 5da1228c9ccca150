// Checker bound to lzf_wear_lvl: translation against a shadow map, and the map invariants per bank
module lzf_wear_lvl_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input cfg_t                                     cfg_i,
    input logic                                     arb_wl_pre_valid_i,
    input logic                                     arb_wl_pre_host_i,
    input logic                                     arb_wl_pre_retry_i,
    input la_t                                      rd_wl_host_la_i,
    input la_t         [    BANKS-1:0]              rd_wl_retry_la_i,
    input la_t         [    BANKS-1:0]              rd_wl_park_la_i,
    input slot_pick_t                               arb_wl_slot_pick_i,
    input la_t                                      lb_wl_job_sum_i,
    input xlate_t                                   wl_xlate_o,
    input map_wr_t                                  reg_unit_wr_i,
    input logic                                     wl_reg_wr_err_o,
    input logic        [MAP_SEQ_W-1:0]              wl_map_seq_o,
    input job_result_t                              pv_job_result_i,
    input region_cmd_t                              scrub_wl_region_i,
    input logic                                     arb_wl_maint_start_i,
    input job_grant_t                               wl_arb_maint_o,
    input logic        [    BANKS-1:0][  SPARE_W:0] wl_pv_spare_ptr_o,
    input la_t         [    BANKS-1:0]              start_dut,
    input slot_t       [    BANKS-1:0]              gap_dut,
    input logic                                     rewrite_valid_dut,
    input bank_t                                    rewrite_bank_dut,
    input slot_t                                    rewrite_slot_dut,
    input logic        [   SPARES-1:0]              retire_valid,
    input bank_t       [   SPARES-1:0]              retire_bank,
    input slot_t       [   SPARES-1:0]              retire_slot,
    input logic        [   SPARES-1:0][SPARE_W-1:0] retire_spare
);

  localparam int unsigned VERSION_W = 32;
  localparam int unsigned BANK_LINES = bank_lines(BANKS);
  localparam int unsigned BANK_SPARES = bank_spares(BANKS);
  localparam int unsigned BANK_ROWS = BANK_LINES + 1 + BANK_SPARES;
  localparam int unsigned START_MOD = BANK_LINES;

  typedef logic [SPARE_W:0] spare_ptr_t;

  // Shadow of the map, built from the accepted register writes and the job
  // completions
  la_t start_q[BANKS];
  slot_t gap_q[BANKS];
  spare_ptr_t spare_ptr_q[BANKS];
  logic rewrite_valid_q;
  bank_t rewrite_bank_q;
  slot_t rewrite_slot_q;
  logic [MAP_SEQ_W-1:0] seq_q;
  job_grant_t started_q;
  logic [REGIONS-1:0] format_q;
  logic [SPARES-1:0] retire_valid_q;
  bank_t retire_bank_q[SPARES];
  slot_t retire_slot_q[SPARES];
  logic [SPARE_W-1:0] retire_spare_q[SPARES];
  logic [VERSION_W-1:0] version_q;

  function automatic int unsigned bank_of(la_t la);
    return (BANKS > 1) ? int'(la[BANK_LA_BIT]) : 0;
  endfunction

  function automatic int unsigned line_of(la_t la);
    return int'(la) % BANK_LINES;
  endfunction

  // Slot of a line by the start-gap rule of its bank
  function automatic slot_t slot_of(la_t la, la_t start, slot_t gap);
    int unsigned base;
    base = (line_of(la) + int'(start)) % BANK_LINES;
    return slot_t'(base) + slot_t'(slot_t'(base) >= gap);
  endfunction

  function automatic region_t region_model(int unsigned bank, slot_t slot);
    if (BANKS > 1) begin
      return region_t'(16 * bank + ((slot == slot_t'(BANK_LINES)) ? 15 : int'(slot) / 1024));
    end
    return slot[SLOT_W-1] ? region_t'(REGIONS - 1) : slot[REGION_SHIFT+:REGION_W];
  endfunction

  logic map_write;
  logic retire_write;
  int unsigned retire_index;
  logic new_valid;
  bank_t new_bank;
  slot_t new_slot;
  logic [SPARE_W-1:0] new_spare;
  logic duplicate;

  int unsigned word;
  logic region_addr;
  logic retire_addr;
  logic bank1_addr;

  assign word = int'(reg_unit_wr_i.addr);
  assign region_addr = (word >= int'(RA_REGION0)) && (word < int'(RA_REGION0) + REGIONS);
  assign retire_addr = (word >= int'(RA_RETIRE0)) && (word < int'(RA_RETIRE0) + SPARES);
  assign bank1_addr = (BANKS > 1) && ((reg_unit_wr_i.addr == RA_START1)
      || (reg_unit_wr_i.addr == RA_GAP1) || (reg_unit_wr_i.addr == RA_SPARE_PTR1));
  assign map_write = reg_unit_wr_i.write && !wl_reg_wr_err_o
      && ((reg_unit_wr_i.addr == RA_START) || (reg_unit_wr_i.addr == RA_GAP) || region_addr
          || retire_addr || (reg_unit_wr_i.addr == RA_SPARE_PTR)
          || (reg_unit_wr_i.addr == RA_REWRITE) || bank1_addr);
  assign retire_write = map_write && retire_addr;
  assign retire_index = word - int'(RA_RETIRE0);
  assign new_valid = reg_unit_wr_i.wdata[31];
  assign new_bank = (BANKS > 1) ? bank_t'(reg_unit_wr_i.wdata[24]) : '0;
  assign new_slot = reg_unit_wr_i.wdata[SLOT_W-1:0];
  assign new_spare = reg_unit_wr_i.wdata[16+:SPARE_W];

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid_q[i] && (i != retire_index) && (retire_bank_q[i] == new_bank)
          && ((retire_slot_q[i] == new_slot) || (retire_spare_q[i] == new_spare))) begin
        duplicate = 1'b1;
      end
    end
  end

  // A moved line must sit in the old gap slot of its bank once the move has completed
  logic  move_lost_q;
  la_t   moved_la_q;
  slot_t moved_slot_q;

  function automatic slot_t clamp_gap(logic [31:0] data);
    return (data[SLOT_W-1:0] > slot_t'(BANK_LINES)) ? slot_t'(BANK_LINES) : data[SLOT_W-1:0];
  endfunction

  function automatic spare_ptr_t clamp_ptr(int unsigned value);
    return spare_ptr_t'((value > BANK_SPARES) ? BANK_SPARES : value);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        start_q[b] <= '0;
        gap_q[b] <= slot_t'(BANK_LINES);
        spare_ptr_q[b] <= '0;
      end
      format_q <= '0;
      retire_valid_q <= '0;
      version_q <= '0;
      rewrite_valid_q <= 1'b0;
      rewrite_bank_q <= '0;
      rewrite_slot_q <= '0;
      seq_q <= '0;
      started_q <= '0;
      move_lost_q <= 1'b0;
      moved_la_q <= '0;
      moved_slot_q <= '0;
      for (int i = 0; i < SPARES; i++) begin
        retire_bank_q[i]  <= '0;
        retire_slot_q[i]  <= '0;
        retire_spare_q[i] <= '0;
      end
    end else begin
      automatic logic job_change = 1'b0;
      automatic int unsigned job_bank = (BANKS > 1) ? int'(pv_job_result_i.bank) : 0;
      if (arb_wl_maint_start_i) started_q <= wl_arb_maint_o;
      move_lost_q <= 1'b0;
      if (map_write) begin
        version_q <= version_q + 1'b1;
        if (reg_unit_wr_i.addr == RA_START) begin
          start_q[0] <= la_t'(reg_unit_wr_i.wdata % START_MOD);
        end else if (reg_unit_wr_i.addr == RA_GAP) begin
          gap_q[0] <= clamp_gap(reg_unit_wr_i.wdata);
        end else if (reg_unit_wr_i.addr == RA_SPARE_PTR) begin
          spare_ptr_q[0] <= clamp_ptr(reg_unit_wr_i.wdata[SPARE_W:0]);
        end else if (bank1_addr && (reg_unit_wr_i.addr == RA_START1)) begin
          start_q[BANKS-1] <= la_t'(reg_unit_wr_i.wdata % START_MOD);
        end else if (bank1_addr && (reg_unit_wr_i.addr == RA_GAP1)) begin
          gap_q[BANKS-1] <= clamp_gap(reg_unit_wr_i.wdata);
        end else if (bank1_addr) begin
          spare_ptr_q[BANKS-1] <= clamp_ptr(reg_unit_wr_i.wdata[SPARE_W-1:0]);
        end else if (reg_unit_wr_i.addr == RA_REWRITE) begin
          rewrite_valid_q <= reg_unit_wr_i.wdata[31];
          rewrite_bank_q  <= (BANKS > 1) ? bank_t'(reg_unit_wr_i.wdata[16]) : '0;
          rewrite_slot_q  <= reg_unit_wr_i.wdata[SLOT_W-1:0];
        end else if (retire_write) begin
          retire_valid_q[retire_index] <= new_valid;
          retire_bank_q[retire_index]  <= new_bank;
          retire_slot_q[retire_index]  <= new_slot;
          retire_spare_q[retire_index] <= new_spare;
        end else begin
          format_q[word-int'(RA_REGION0)] <= reg_unit_wr_i.wdata[0];
        end
      end
      if (pv_job_result_i.valid) begin
        if ((pv_job_result_i.spares != '0)
            && (int'(spare_ptr_q[job_bank]) + int'(pv_job_result_i.spares) <= BANK_SPARES)) begin
          automatic int entry = -1;
          for (int i = 0; i < SPARES; i++) begin
            if (retire_valid_q[i] && (retire_slot_q[i] == pv_job_result_i.slot)
                && (int'(retire_bank_q[i]) == job_bank)) begin
              entry = i;
            end
          end
          for (int i = 0; (i < SPARES) && (entry < 0); i++) begin
            if (!retire_valid_q[i]) entry = i;
          end
          retire_valid_q[entry] <= 1'b1;
          retire_bank_q[entry]  <= bank_t'(job_bank);
          retire_slot_q[entry]  <= pv_job_result_i.slot;
          retire_spare_q[entry] <= SPARE_W'(spare_ptr_q[job_bank] + pv_job_result_i.spares - 1'b1);
          spare_ptr_q[job_bank] <= spare_ptr_q[job_bank] + pv_job_result_i.spares;
          job_change = 1'b1;
        end
        if (pv_job_result_i.kind == JOB_MOVE) begin
          automatic la_t   start_next = start_q[job_bank];
          automatic slot_t gap_next;
          if (gap_q[job_bank] == '0) begin
            gap_next   = slot_t'(BANK_LINES);
            start_next = la_t'((int'(start_q[job_bank]) + 1) % START_MOD);
          end else begin
            gap_next = gap_q[job_bank] - 1'b1;
          end
          gap_q[job_bank] <= gap_next;
          start_q[job_bank] <= start_next;
          moved_la_q <= started_q.la;
          moved_slot_q <= gap_q[job_bank];
          move_lost_q <= (started_q.kind == JOB_MOVE) && ((bank_of(
              started_q.la
          ) != job_bank) || (slot_of(
              started_q.la, start_next, gap_next
          ) != gap_q[job_bank]));
          job_change = 1'b1;
        end
        if ((pv_job_result_i.kind == JOB_PATROL) && pv_job_result_i.saved) begin
          rewrite_valid_q <= 1'b1;
          rewrite_bank_q  <= started_q.src.bank;
          rewrite_slot_q  <= started_q.src.slot;
          job_change = 1'b1;
        end
        if (pv_job_result_i.kind == JOB_RESTORE) begin
          rewrite_valid_q <= 1'b0;
          job_change = 1'b1;
        end
      end
      if (scrub_wl_region_i.valid && (scrub_wl_region_i.op == REGION_MIGRATE_START)) begin
        format_q[scrub_wl_region_i.region] <= 1'b1;
      end
      seq_q <= seq_q + (MAP_SEQ_W)'(job_change) + (MAP_SEQ_W)'(scrub_wl_region_i.valid);
      if (job_change || scrub_wl_region_i.valid) version_q <= version_q + 1'b1;
    end
  end

  // Map changes of the hardware
  a_map_seq :
  assert property (@(posedge clk) disable iff (!rst_n) wl_map_seq_o == seq_q)
  else $error("MAP_SEQ %0d, expected %0d", wl_map_seq_o, seq_q);

  logic ptr_equal;
  logic bank_regs_equal;

  always_comb begin
    ptr_equal = 1'b1;
    bank_regs_equal = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (wl_pv_spare_ptr_o[b] != spare_ptr_q[b]) ptr_equal = 1'b0;
      if ((start_dut[b] != start_q[b]) || (gap_dut[b] != gap_q[b])) bank_regs_equal = 1'b0;
    end
  end

  a_spare_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_equal)
  else $error("spare pointer differs from the model");

  a_move_lands :
  assert property (@(posedge clk) disable iff (!rst_n) !move_lost_q)
  else $error("line %0d not in slot %0d of its bank after its move", moved_la_q, moved_slot_q);

  a_map_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_regs_equal && (rewrite_valid_dut == rewrite_valid_q)
      && (rewrite_bank_dut == rewrite_bank_q) && (rewrite_slot_dut == rewrite_slot_q))
  else $error("START, GAP or REWRITE differs from the model");

  logic table_equal;

  always_comb begin
    table_equal = 1'b1;
    for (int i = 0; i < SPARES; i++) begin
      if ((retire_valid[i] != retire_valid_q[i]) || (retire_valid[i]
          && ((retire_slot[i] != retire_slot_q[i]) || (retire_spare[i] != retire_spare_q[i])
          || (retire_bank[i] != retire_bank_q[i]))))
      begin
        table_equal = 1'b0;
      end
    end
  end

  a_table_model :
  assert property (@(posedge clk) disable iff (!rst_n) table_equal)
  else $error("retirement table differs from the model");

  // The table invariant of the proof, per bank: among the valid entries no bank
  // and slot and no bank and spare twice, and every spare below its bank's pointer
  logic table_unique;

  always_comb begin
    table_unique = 1'b1;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid[i] && ((SPARE_W + 1)'(retire_spare[i])
          >= wl_pv_spare_ptr_o[(BANKS>1)?int'(retire_bank[i]):0])) begin
        table_unique = 1'b0;
      end
      if (retire_valid[i] && (BANKS == 1) && (retire_bank[i] != '0)) begin
        table_unique = 1'b0;
      end
      for (int k = i + 1; k < SPARES; k++) begin
        if (retire_valid[i] && retire_valid[k] && (retire_bank[i] == retire_bank[k])
            && ((retire_slot[i] == retire_slot[k]) || (retire_spare[i] == retire_spare[k])))
        begin
          table_unique = 1'b0;
        end
      end
    end
  end

  a_table_unique :
  assert property (@(posedge clk) disable iff (!rst_n) table_unique)
  else
    $error(
        "retirement table repeats a bank and slot or a bank and spare, or holds an unclaimed spare"
    );

  // A job changes only its own bank's map: START, GAP, spare pointer and the
  // entries of the other bank hold across its completion
  logic job_other_q;
  int unsigned job_other_bank_q;
  la_t other_start_q;
  slot_t other_gap_q;
  spare_ptr_t other_ptr_q;
  logic [SPARES-1:0] other_valid_q;
  slot_t other_slot_q[SPARES];
  logic [SPARE_W-1:0] other_spare_q[SPARES];
  logic [SPARES-1:0] other_owned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_other_q <= 1'b0;
      job_other_bank_q <= 0;
      other_start_q <= '0;
      other_gap_q <= '0;
      other_ptr_q <= '0;
      other_valid_q <= '0;
      other_owned_q <= '0;
    end else begin
      automatic int unsigned other = (BANKS > 1) ? 1 - int'(pv_job_result_i.bank) : 0;
      job_other_q <= (BANKS > 1) && pv_job_result_i.valid && !map_write;
      job_other_bank_q <= other;
      other_start_q <= start_dut[other];
      other_gap_q <= gap_dut[other];
      other_ptr_q <= wl_pv_spare_ptr_o[other];
      for (int i = 0; i < SPARES; i++) begin
        other_valid_q[i] <= retire_valid[i];
        other_owned_q[i] <= retire_valid[i] && (int'(retire_bank[i]) == other);
        other_slot_q[i]  <= retire_slot[i];
        other_spare_q[i] <= retire_spare[i];
      end
    end
  end

  logic other_kept;

  always_comb begin
    other_kept = (start_dut[job_other_bank_q] == other_start_q)
        && (gap_dut[job_other_bank_q] == other_gap_q)
        && (wl_pv_spare_ptr_o[job_other_bank_q] == other_ptr_q);
    for (int i = 0; i < SPARES; i++) begin
      if (other_owned_q[i] && (!retire_valid[i] || (int'(retire_bank[i]) != job_other_bank_q)
          || (retire_slot[i] != other_slot_q[i]) || (retire_spare[i] != other_spare_q[i]))) begin
        other_kept = 1'b0;
      end
      if (!other_owned_q[i] && retire_valid[i] && (int'(retire_bank[i]) == job_other_bank_q)) begin
        other_kept = 1'b0;
      end
    end
  end

  a_job_own_bank :
  assert property (@(posedge clk) disable iff (!rst_n) job_other_q |-> other_kept)
  else $error("a line job changed the map of the other bank");

  // Maintenance offers against the shadow map
  function automatic row_t shadow_row(int unsigned bank, slot_t slot);
    row_t row;
    row = slot;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid_q[i] && (retire_slot_q[i] == slot) && (int'(retire_bank_q[i]) == bank)) begin
        row = row_t'(BANK_LINES + 1 + int'(retire_spare_q[i]));
      end
    end
    return row;
  endfunction

  function automatic logic offer_ok(job_grant_t job);
    int unsigned bank;
    slot_t src;
    slot_t dst;
    slot_t line;
    region_t fmt_region;
    bank = (BANKS > 1) ? int'(job.xl.bank) : 0;
    case (job.kind)
      JOB_RESTORE: begin
        if (int'(rewrite_bank_q) != bank) return 1'b0;
        src = gap_q[bank];
        dst = rewrite_slot_q;
      end
      JOB_MOVE: begin
        src = (gap_q[bank] == '0) ? slot_t'(BANK_LINES) : gap_q[bank] - 1'b1;
        dst = gap_q[bank];
      end
      JOB_PATROL: begin
        src = job.src.slot;
        dst = gap_q[bank];
      end
      default: return 1'b0;
    endcase
    line = (job.kind == JOB_RESTORE) ? dst : src;
    fmt_region = (job.kind == JOB_PATROL) ? region_model(bank, src) : region_model(bank, dst);
    return (job.src.bank == job.xl.bank) && (bank_of(
        job.la
    ) == bank) && (job.src.slot == src) && (job.xl.slot == dst) &&
        (src != gap_q[bank] || job.kind == JOB_RESTORE) && (job.src.row == shadow_row(
        bank, src
    )) && (job.xl.row == shadow_row(
        bank, dst
    )) && (job.src.region == region_model(
        bank, src
    )) && (job.xl.region == region_model(
        bank, dst
    )) && (job.xl.fmt == fmt_e'(format_q[fmt_region])) && (slot_of(
        job.la, start_q[bank], gap_q[bank]
    ) == line) && ((job.kind != JOB_RESTORE) || rewrite_valid_q) &&
        ((job.kind == JOB_PATROL) || (!job.rewrite_all && !job.migrating));
  endfunction

  logic offer_good;

  always_comb offer_good = offer_ok(wl_arb_maint_o);

  a_maint_offer :
  assert property (@(posedge clk) disable iff (!rst_n) wl_arb_maint_o.valid |-> offer_good)
  else $error("maintenance offer %p differs from the map", wl_arb_maint_o);

  // Map writes only with host access off, and the CAM stays one-to-one
  a_write_host_off :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_unit_wr_i.write && cfg_i.host_en) |-> !map_write)
  else $error("map register written while host access is on");

  a_cam_unique :
  assert property (@(posedge clk) disable iff (!rst_n) (retire_write && new_valid) |-> !duplicate)
  else $error("retirement table written with a bank and slot or spare it already holds");

  a_duplicate_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_unit_wr_i.write && retire_addr && new_valid && duplicate) |-> wl_reg_wr_err_o)
  else $error("duplicate retirement entry not refused");

  // Sampled translations. The line buffer checker holds the job's sum to its line
  // and START, so the job's line is taken back out of the sum here.
  function automatic la_t line_from_sum(la_t sum);
    int unsigned bank;
    la_t line;
    bank = bank_of(sum);
    line = la_t'((line_of(sum) + BANK_LINES - int'(start_dut[bank])) % BANK_LINES);
    if (BANKS > 1) line[BANK_LA_BIT] = sum[BANK_LA_BIT];
    return line;
  endfunction

  la_t slot_la;
  la_t sample_other_la;

  if (BANKS > 1) begin : g_slot_la
    assign slot_la = arb_wl_slot_pick_i.park ? rd_wl_park_la_i[arb_wl_slot_pick_i.bank]
        : rd_wl_retry_la_i[arb_wl_slot_pick_i.bank];
  end else begin : g_slot_la_one
    assign slot_la = rd_wl_retry_la_i[0];
  end

  assign sample_other_la = arb_wl_pre_retry_i ? slot_la : line_from_sum(lb_wl_job_sum_i);

  logic sample_q;
  la_t sample_la_q;
  logic write_seen_q;
  logic pair_q;
  la_t pair_la_q;
  row_t pair_row_q;
  bank_t pair_bank_q;
  logic [VERSION_W-1:0] pair_version_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= 1'b0;
      sample_la_q <= '0;
      write_seen_q <= 1'b0;
      pair_q <= 1'b0;
      pair_la_q <= '0;
      pair_row_q <= '0;
      pair_bank_q <= '0;
      pair_version_q <= '0;
    end else begin
      sample_q <= arb_wl_pre_valid_i;
      write_seen_q <= map_write;
      if (arb_wl_pre_valid_i) begin
        sample_la_q <= arb_wl_pre_host_i ? rd_wl_host_la_i : sample_other_la;
      end
      if (sample_q && !write_seen_q) begin
        pair_q <= 1'b1;
        pair_la_q <= sample_la_q;
        pair_row_q <= wl_xlate_o.row;
        pair_bank_q <= wl_xlate_o.bank;
        pair_version_q <= version_q;
      end
    end
  end

  int unsigned sample_bank;
  slot_t model_slot;
  region_t model_region;
  logic model_retired;
  row_t model_row;
  la_t inverse_la;
  logic check;

  always_comb begin
    sample_bank = bank_of(sample_la_q);
    model_slot = slot_of(sample_la_q, start_q[sample_bank], gap_q[sample_bank]);
    model_region = region_model(sample_bank, model_slot);
    model_retired = 1'b0;
    model_row = model_slot;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid_q[i] && (retire_slot_q[i] == model_slot)
          && (int'(retire_bank_q[i]) == sample_bank)) begin
        model_retired = 1'b1;
        model_row = row_t'(BANK_LINES + 1 + int'(retire_spare_q[i]));
      end
    end
    inverse_la = la_t'((int'(wl_xlate_o.slot) - int'(wl_xlate_o.slot > gap_q[sample_bank])
        + BANK_LINES - int'(start_q[sample_bank])) % BANK_LINES);
    if (BANKS > 1) inverse_la[BANK_LA_BIT] = wl_xlate_o.bank;
  end

  assign check = sample_q && !write_seen_q;

  a_xlate_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      check |-> (int'(wl_xlate_o.bank) == sample_bank) && (wl_xlate_o.slot == model_slot)
                && (wl_xlate_o.row == model_row) && (wl_xlate_o.region == model_region)
                && (wl_xlate_o.retired == model_retired)
                && (wl_xlate_o.fmt == fmt_e'(format_q[model_region])))
  else $error("translation of line %0d differs from the start-gap model", sample_la_q);

  a_xlate_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check && (gap_q[sample_bank] <= slot_t'(BANK_LINES))) |-> (inverse_la == sample_la_q)
                                              && (wl_xlate_o.slot != gap_q[sample_bank]))
  else $error("slot of line %0d does not map back to it", sample_la_q);

  a_xlate_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check && pair_q && (pair_version_q == version_q))
      |-> ((pair_la_q == sample_la_q)
           == ((pair_row_q == wl_xlate_o.row) && (pair_bank_q == wl_xlate_o.bank))))
  else $error("lines %0d and %0d break the one-to-one map", pair_la_q, sample_la_q);

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      check |-> (wl_xlate_o.row < row_t'(BANK_ROWS)))
  else $error("translated row out of range");

endmodule
