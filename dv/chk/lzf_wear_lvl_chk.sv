// Checker bound to lzf_wear_lvl: translation against a shadow map, and the map invariants
module lzf_wear_lvl_chk
  import lzf_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input cfg_t                                     cfg_i,
    input logic                                     arb_wl_pre_valid_i,
    input logic                                     arb_wl_pre_host_i,
    input logic                                     arb_wl_pre_retry_i,
    input la_t                                      rd_wl_host_la_i,
    input la_t                                      rd_wl_retry_la_i,
    input la_t                                      lb_wl_job_sum_i,
    input xlate_t                                   wl_xlate_o,
    input map_wr_t                                  reg_unit_wr_i,
    input logic                                     wl_reg_wr_err_o,
    input logic        [MAP_SEQ_W-1:0]              wl_map_seq_o,
    input job_result_t                              pv_job_result_i,
    input region_cmd_t                              scrub_wl_region_i,
    input logic                                     arb_wl_maint_start_i,
    input job_grant_t                               wl_arb_maint_o,
    input logic        [    SPARE_W:0]              wl_pv_spare_ptr_o,
    input la_t                                      start_dut,
    input slot_t                                    gap_dut,
    input logic                                     rewrite_valid_dut,
    input slot_t                                    rewrite_slot_dut,
    input logic        [   SPARES-1:0]              retire_valid,
    input slot_t       [   SPARES-1:0]              retire_slot,
    input logic        [   SPARES-1:0][SPARE_W-1:0] retire_spare
);

  localparam int unsigned VERSION_W = 32;

  // Shadow of the map, built from the accepted register writes and the job
  // completions
  la_t start_q;
  logic [SPARE_W:0] spare_ptr_q;
  logic rewrite_valid_q;
  slot_t rewrite_slot_q;
  logic [MAP_SEQ_W-1:0] seq_q;
  job_grant_t started_q;
  slot_t gap_q;
  logic [REGIONS-1:0] format_q;
  logic [SPARES-1:0] retire_valid_q;
  slot_t retire_slot_q[SPARES];
  logic [SPARE_W-1:0] retire_spare_q[SPARES];
  logic [VERSION_W-1:0] version_q;

  logic map_write;
  logic retire_write;
  int unsigned retire_index;
  logic new_valid;
  slot_t new_slot;
  logic [SPARE_W-1:0] new_spare;
  logic duplicate;

  int unsigned word;
  logic region_addr;
  logic retire_addr;

  assign word = int'(reg_unit_wr_i.addr);
  assign region_addr = (word >= int'(RA_REGION0)) && (word < int'(RA_REGION0) + REGIONS);
  assign retire_addr = (word >= int'(RA_RETIRE0)) && (word < int'(RA_RETIRE0) + SPARES);
  assign map_write = reg_unit_wr_i.write && !wl_reg_wr_err_o
      && ((reg_unit_wr_i.addr == RA_START) || (reg_unit_wr_i.addr == RA_GAP) || region_addr
          || retire_addr || (reg_unit_wr_i.addr == RA_SPARE_PTR)
          || (reg_unit_wr_i.addr == RA_REWRITE));
  assign retire_write = map_write && retire_addr;
  assign retire_index = word - int'(RA_RETIRE0);
  assign new_valid = reg_unit_wr_i.wdata[31];
  assign new_slot = reg_unit_wr_i.wdata[SLOT_W-1:0];
  assign new_spare = reg_unit_wr_i.wdata[16+:SPARE_W];

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid_q[i] && (i != retire_index)
          && ((retire_slot_q[i] == new_slot) || (retire_spare_q[i] == new_spare))) begin
        duplicate = 1'b1;
      end
    end
  end

  // A moved line must sit in the old gap slot once the move has completed
  logic  move_lost_q;
  la_t   moved_la_q;
  slot_t moved_slot_q;

  function automatic slot_t slot_of(la_t la, la_t start, slot_t gap);
    la_t sum;
    sum = la + start;
    return slot_t'(sum) + slot_t'(slot_t'(sum) >= gap);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= '0;
      gap_q <= slot_t'(GAP_RESET);
      format_q <= '0;
      retire_valid_q <= '0;
      version_q <= '0;
      spare_ptr_q <= '0;
      rewrite_valid_q <= 1'b0;
      rewrite_slot_q <= '0;
      seq_q <= '0;
      started_q <= '0;
      move_lost_q <= 1'b0;
      moved_la_q <= '0;
      moved_slot_q <= '0;
      for (int i = 0; i < SPARES; i++) begin
        retire_slot_q[i]  <= '0;
        retire_spare_q[i] <= '0;
      end
    end else begin
      automatic logic job_change = 1'b0;
      automatic logic [MAP_SEQ_W-1:0] seq_next = seq_q;
      automatic la_t start_next = start_q;
      automatic slot_t gap_next = gap_q;
      if (arb_wl_maint_start_i) started_q <= wl_arb_maint_o;
      move_lost_q <= 1'b0;
      if (map_write) begin
        version_q <= version_q + 1'b1;
        if (reg_unit_wr_i.addr == RA_START) begin
          start_q <= reg_unit_wr_i.wdata[LA_W-1:0];
        end else if (reg_unit_wr_i.addr == RA_GAP) begin
          gap_q <= (reg_unit_wr_i.wdata[SLOT_W-1:0] > slot_t'(LINES)) ? slot_t'(LINES)
              : reg_unit_wr_i.wdata[SLOT_W-1:0];
        end else if (reg_unit_wr_i.addr == RA_SPARE_PTR) begin
          spare_ptr_q <= (reg_unit_wr_i.wdata[SPARE_W:0] > (SPARE_W + 1)'(SPARES))
              ? (SPARE_W + 1)'(SPARES) : reg_unit_wr_i.wdata[SPARE_W:0];
        end else if (reg_unit_wr_i.addr == RA_REWRITE) begin
          rewrite_valid_q <= reg_unit_wr_i.wdata[31];
          rewrite_slot_q  <= reg_unit_wr_i.wdata[SLOT_W-1:0];
        end else if (retire_write) begin
          retire_valid_q[retire_index] <= new_valid;
          retire_slot_q[retire_index]  <= new_slot;
          retire_spare_q[retire_index] <= new_spare;
        end else begin
          format_q[word-int'(RA_REGION0)] <= reg_unit_wr_i.wdata[0];
        end
      end
      if (pv_job_result_i.valid) begin
        if ((pv_job_result_i.spares != '0)
            && (int'(spare_ptr_q) + int'(pv_job_result_i.spares) <= SPARES)) begin
          automatic int entry = -1;
          for (int i = 0; i < SPARES; i++) begin
            if (retire_valid_q[i] && (retire_slot_q[i] == pv_job_result_i.slot)) entry = i;
          end
          for (int i = 0; (i < SPARES) && (entry < 0); i++) begin
            if (!retire_valid_q[i]) entry = i;
          end
          retire_valid_q[entry] <= 1'b1;
          retire_slot_q[entry] <= pv_job_result_i.slot;
          retire_spare_q[entry] <= SPARE_W'(spare_ptr_q + pv_job_result_i.spares - 1'b1);
          spare_ptr_q <= spare_ptr_q + pv_job_result_i.spares;
          job_change = 1'b1;
        end
        if (pv_job_result_i.kind == JOB_MOVE) begin
          if (gap_q == '0) begin
            gap_next   = slot_t'(LINES);
            start_next = start_q + 1'b1;
          end else begin
            gap_next = gap_q - 1'b1;
          end
          gap_q <= gap_next;
          start_q <= start_next;
          moved_la_q <= started_q.la;
          moved_slot_q <= gap_q;
          move_lost_q <= (started_q.kind == JOB_MOVE) && (slot_of(
              started_q.la, start_next, gap_next
          ) != gap_q);
          job_change = 1'b1;
        end
        if ((pv_job_result_i.kind == JOB_PATROL) && pv_job_result_i.saved) begin
          rewrite_valid_q <= 1'b1;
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
      seq_next = seq_q + (MAP_SEQ_W)'(job_change) + (MAP_SEQ_W)'(scrub_wl_region_i.valid);
      seq_q <= seq_next;
      if (job_change || scrub_wl_region_i.valid) version_q <= version_q + 1'b1;
    end
  end

  // Map changes of the hardware
  a_map_seq :
  assert property (@(posedge clk) disable iff (!rst_n) wl_map_seq_o == seq_q)
  else $error("MAP_SEQ %0d, expected %0d", wl_map_seq_o, seq_q);

  a_spare_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) wl_pv_spare_ptr_o == spare_ptr_q)
  else $error("SPARE_PTR %0d, expected %0d", wl_pv_spare_ptr_o, spare_ptr_q);

  a_move_lands :
  assert property (@(posedge clk) disable iff (!rst_n) !move_lost_q)
  else $error("line %0d not in slot %0d after its move", moved_la_q, moved_slot_q);

  a_map_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_dut == start_q) && (gap_dut == gap_q) && (rewrite_valid_dut == rewrite_valid_q)
      && (rewrite_slot_dut == rewrite_slot_q))
  else $error("START, GAP or REWRITE differs from the model");

  logic table_equal;

  always_comb begin
    table_equal = 1'b1;
    for (int i = 0; i < SPARES; i++) begin
      if ((retire_valid[i] != retire_valid_q[i]) || (retire_valid[i]
          && ((retire_slot[i] != retire_slot_q[i]) || (retire_spare[i] != retire_spare_q[i]))))
      begin
        table_equal = 1'b0;
      end
    end
  end

  a_table_model :
  assert property (@(posedge clk) disable iff (!rst_n) table_equal)
  else $error("retirement table differs from the model");

  // The table invariant of the proof: among the valid entries no slot and no
  // spare twice, and every spare below SPARE_PTR
  logic table_unique;

  always_comb begin
    table_unique = 1'b1;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid[i] && ((SPARE_W + 1)'(retire_spare[i]) >= wl_pv_spare_ptr_o)) begin
        table_unique = 1'b0;
      end
      for (int k = i + 1; k < SPARES; k++) begin
        if (retire_valid[i] && retire_valid[k] && ((retire_slot[i] == retire_slot[k])
            || (retire_spare[i] == retire_spare[k]))) begin
          table_unique = 1'b0;
        end
      end
    end
  end

  a_table_unique :
  assert property (@(posedge clk) disable iff (!rst_n) table_unique)
  else $error("retirement table repeats a slot or a spare, or holds an unclaimed spare");

  // Maintenance offers against the shadow map
  function automatic row_t shadow_row(slot_t slot);
    row_t row;
    row = slot;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid_q[i] && (retire_slot_q[i] == slot)) begin
        row = row_t'(SPARE_BASE + int'(retire_spare_q[i]));
      end
    end
    return row;
  endfunction

  function automatic region_t shadow_region(slot_t slot);
    return slot[SLOT_W-1] ? region_t'(REGIONS - 1) : slot[REGION_SHIFT+:REGION_W];
  endfunction

  function automatic logic offer_ok(job_grant_t job);
    slot_t   src;
    slot_t   dst;
    slot_t   line;
    region_t fmt_region;
    case (job.kind)
      JOB_RESTORE: begin
        src = gap_q;
        dst = rewrite_slot_q;
      end
      JOB_MOVE: begin
        src = (gap_q == '0) ? slot_t'(LINES) : gap_q - 1'b1;
        dst = gap_q;
      end
      JOB_PATROL: begin
        src = job.src.slot;
        dst = gap_q;
      end
      default: return 1'b0;
    endcase
    line = (job.kind == JOB_RESTORE) ? dst : src;
    fmt_region = (job.kind == JOB_PATROL) ? shadow_region(src) : shadow_region(dst);
    return (job.src.slot == src) && (job.xl.slot == dst) && (src != gap_q || job.kind == JOB_RESTORE)
        && (job.src.row == shadow_row(
        src
    )) && (job.xl.row == shadow_row(
        dst
    )) && (job.src.region == shadow_region(
        src
    )) && (job.xl.region == shadow_region(
        dst
    )) && (job.xl.fmt == fmt_e'(format_q[fmt_region])) && (slot_of(
        job.la, start_q, gap_q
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
  else $error("retirement table written with a slot or a spare it already holds");

  a_duplicate_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_unit_wr_i.write && retire_addr && new_valid && duplicate) |-> wl_reg_wr_err_o)
  else $error("duplicate retirement entry not refused");

  // Sampled translations. The line buffer checker holds the job's sum to its line
  // and START, so the job's line is taken back out of the sum here.
  la_t sample_other_la;

  assign sample_other_la = arb_wl_pre_retry_i ? rd_wl_retry_la_i : la_t'(lb_wl_job_sum_i - start_dut);

  logic sample_q;
  la_t sample_la_q;
  logic write_seen_q;
  logic pair_q;
  la_t pair_la_q;
  row_t pair_row_q;
  logic [VERSION_W-1:0] pair_version_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_q <= 1'b0;
      sample_la_q <= '0;
      write_seen_q <= 1'b0;
      pair_q <= 1'b0;
      pair_la_q <= '0;
      pair_row_q <= '0;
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
        pair_version_q <= version_q;
      end
    end
  end

  slot_t model_slot;
  region_t model_region;
  logic model_retired;
  row_t model_row;
  la_t inverse_la;
  logic check;

  always_comb begin
    la_t sum;
    sum = sample_la_q + start_q;
    model_slot = slot_t'(sum) + slot_t'(slot_t'(sum) >= gap_q);
    model_region = model_slot[SLOT_W-1] ? region_t'(REGIONS - 1) : model_slot[REGION_SHIFT+:REGION_W];
    model_retired = 1'b0;
    model_row = model_slot;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_valid_q[i] && (retire_slot_q[i] == model_slot)) begin
        model_retired = 1'b1;
        model_row = row_t'(SPARE_BASE + int'(retire_spare_q[i]));
      end
    end
    inverse_la = la_t'(wl_xlate_o.slot - slot_t'(wl_xlate_o.slot > gap_q) - slot_t'(start_q));
  end

  assign check = sample_q && !write_seen_q;

  a_xlate_model :
  assert property (@(posedge clk) disable iff (!rst_n)
      check |-> (wl_xlate_o.slot == model_slot) && (wl_xlate_o.row == model_row)
                && (wl_xlate_o.region == model_region) && (wl_xlate_o.retired == model_retired)
                && (wl_xlate_o.fmt == fmt_e'(format_q[model_region])))
  else $error("translation of line %0d differs from the start-gap model", sample_la_q);

  a_xlate_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check && (gap_q <= slot_t'(LINES))) |-> (inverse_la == sample_la_q)
                                              && (wl_xlate_o.slot != gap_q))
  else $error("slot of line %0d does not map back to it", sample_la_q);

  a_xlate_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check && pair_q && (pair_version_q == version_q) && (gap_q <= slot_t'(LINES)))
      |-> ((pair_la_q == sample_la_q) == (pair_row_q == wl_xlate_o.row)))
  else $error("lines %0d and %0d break the one-to-one map", pair_la_q, sample_la_q);

  a_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (check && (gap_q <= slot_t'(LINES))) |-> (wl_xlate_o.row < row_t'(ROWS)))
  else $error("translated row out of range");

endmodule
