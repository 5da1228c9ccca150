// Start-gap translation, retirement remap and the map registers.
//
// We register LA + START in the decision cycle and finish the translation in
// the grant cycle: GAP compare and +1 give the slot, the slot picks its region,
// and a 64-entry CAM on the slot swaps a retired slot for its spare row. Line
// jobs change the map when they complete (gap move, retirement, REWRITE record),
// the scrub unit changes region formats, and software writes the map registers
// over APB only while host access is off.
module lzf_wear_lvl
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  cfg_t                                    cfg_i,
    input  logic                                    arb_wl_pre_valid_i,
    input  logic                                    arb_wl_pre_host_i,
    input  logic                                    arb_wl_pre_retry_i,
    input  la_t                                     rd_wl_host_la_i,
    input  la_t                                     arb_wl_slot_la_i,
    input  la_t                                     lb_wl_job_sum_i,
    output la_t         [     BANKS-1:0]            wl_lb_start_o,
    output xlate_t                                  wl_xlate_o,
    input  map_wr_t                                 reg_unit_wr_i,
    input  logic        [APB_ADDR_W-1:2]            reg_unit_addr_i,
    output logic        [APB_DATA_W-1:0]            wl_reg_rdata_o,
    output logic                                    wl_reg_hit_o,
    output logic                                    wl_reg_wr_err_o,
    output logic        [ MAP_SEQ_W-1:0]            wl_map_seq_o,
    output logic                                    wl_map_change_o,
    input  job_result_t                             pv_job_result_i,
    input  region_cmd_t                             scrub_wl_region_i,
    input  patrol_req_t                             scrub_arb_patrol_i,
    input  logic                                    arb_wl_maint_start_i,
    output job_grant_t                              wl_arb_maint_o,
    output logic                                    wl_arb_maint_first_o,
    output logic                                    wl_arb_rewrite_valid_o,
    output la_t                                     wl_arb_rewrite_la_o,
    output logic        [     BANKS-1:0][SPARE_W:0] wl_pv_spare_ptr_o,
    output logic        [   REGIONS-1:0]            wl_scrub_format_o,
    output logic        [   REGIONS-1:0]            wl_scrub_migrate_o,
    output slot_t       [     BANKS-1:0]            wl_scrub_gap_o
);

  localparam int unsigned SPARE_PTR_W = SPARE_W + 1;
  localparam int unsigned REGION_INDEX_W = 5;
  localparam int unsigned RETIRE_INDEX_W = 6;
  localparam int unsigned RETIRE_VALID_BIT = 31;
  localparam int unsigned RETIRE_BANK_BIT = 24;
  localparam int unsigned RETIRE_SPARE_LSB = 16;
  localparam int unsigned REGION_FORMAT_BIT = 0;
  localparam int unsigned REGION_MIGRATE_BIT = 1;
  localparam int unsigned REWRITE_VALID_BIT = 31;
  localparam int unsigned REWRITE_BANK_BIT = 16;
  localparam region_t LAST_REGION = region_t'(REGIONS - 1);

  // Map sizes of one bank
  localparam int unsigned BANK_LINES = bank_lines(BANKS);
  localparam int unsigned BANK_SPARES = bank_spares(BANKS);
  localparam row_t SPARE_ROW_BASE = row_t'(BANK_LINES + 1);
  localparam int unsigned START_W = (BANKS > 1) ? BANK_LA_BIT : LA_W;
  localparam int unsigned SPARE_FIELD_W = SPARE_PTR_W;
  localparam int unsigned SPARE1_FIELD_W = SPARE_W;

  typedef logic [SPARE_PTR_W-1:0] spare_ptr_t;
  typedef logic [SPARE_W-1:0] spare_t;
  typedef logic [APB_ADDR_W-1:2] word_addr_t;

  typedef struct packed {
    logic   valid;
    spare_t spare;
    slot_t  slot;
  } retire_entry_t;

  typedef struct packed {
    logic migrate;
    fmt_e fmt;
  } region_entry_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
  } rewrite_t;

  // Bank as an index of the per-bank registers, constant with one bank
  function automatic int unsigned bank_index(bank_t bank);
    return (BANKS > 1) ? int'(bank) : 0;
  endfunction

  la_t [BANKS-1:0] start_bank;
  slot_t [BANKS-1:0] gap_bank;
  spare_ptr_t [BANKS-1:0] spare_ptr_bank;
  la_t start_q;
  slot_t gap_q;
  spare_ptr_t spare_ptr_q;
  rewrite_t rewrite_q;
  bank_t rewrite_bank;
  region_entry_t region_q[REGIONS];
  retire_entry_t retire_q[SPARES];
  bank_t [SPARES-1:0] retire_bank;
  logic [MAP_SEQ_W-1:0] map_seq_q;
  logic map_change_q;
  la_t sum_grant;

  // Bank 0's registers under their one-bank names
  assign start_q = start_bank[0];
  assign gap_q = gap_bank[0];
  assign spare_ptr_q = spare_ptr_bank[0];

  // Register decode
  localparam int unsigned REGION_BLOCK_LSB = 2 + REGION_INDEX_W;
  localparam int unsigned RETIRE_BLOCK_LSB = 2 + RETIRE_INDEX_W;

  typedef logic [APB_ADDR_W-1:REGION_BLOCK_LSB] region_block_t;
  typedef logic [APB_ADDR_W-1:RETIRE_BLOCK_LSB] retire_block_t;

  function automatic logic is_region(region_block_t block);
    return block == RA_REGION0[APB_ADDR_W-1:REGION_BLOCK_LSB];
  endfunction

  function automatic logic is_retire(retire_block_t block);
    return block == RA_RETIRE0[APB_ADDR_W-1:RETIRE_BLOCK_LSB];
  endfunction

  // With one bank the addresses of bank 1's registers stay unmapped
  function automatic logic is_bank1(word_addr_t addr);
    return (BANKS > 1) && ((addr == RA_START1) || (addr == RA_GAP1) || (addr == RA_SPARE_PTR1));
  endfunction

  function automatic logic is_map(word_addr_t addr);
    return (addr == RA_START) || (addr == RA_GAP) || (addr == RA_SPARE_PTR)
        || (addr == RA_REWRITE) || is_region(addr[APB_ADDR_W-1:REGION_BLOCK_LSB]) ||
        is_retire(addr[APB_ADDR_W-1:RETIRE_BLOCK_LSB]) || is_bank1(addr);
  endfunction

  word_addr_t wr_addr;
  logic [APB_DATA_W-1:0] wr_data;
  logic wr_hit;
  logic wr_allowed;
  logic [REGION_INDEX_W-1:0] wr_region;
  logic [RETIRE_INDEX_W-1:0] wr_retire;
  retire_entry_t wr_retire_entry;
  bank_t wr_retire_bank;
  logic retire_conflict;

  assign wr_addr = reg_unit_wr_i.addr;
  assign wr_data = reg_unit_wr_i.wdata;
  assign wr_hit = reg_unit_wr_i.write && is_map(wr_addr);
  assign wr_region = wr_addr[2+:REGION_INDEX_W];
  assign wr_retire = wr_addr[2+:RETIRE_INDEX_W];
  assign wr_retire_entry = '{
          valid: wr_data[RETIRE_VALID_BIT],
          spare: wr_data[RETIRE_SPARE_LSB+:SPARE_W],
          slot: wr_data[SLOT_W-1:0]
      };
  assign wr_retire_bank = (BANKS > 1) ? bank_t'(wr_data[RETIRE_BANK_BIT]) : '0;

  // Written START, GAP and SPARE_PTR of either bank, out-of-range values stored
  // as the nearest legal value. With two banks START keeps its bank's lines.
  la_t start_write;
  slot_t gap_write;
  spare_ptr_t spare_ptr_field;
  spare_ptr_t spare_ptr_write;
  bank_t wr_ptr_bank;

  assign start_write = la_t'(wr_data[START_W-1:0]);
  assign gap_write = (wr_data[SLOT_W-1:0] > slot_t'(BANK_LINES)) ? slot_t'(BANK_LINES)
      : wr_data[SLOT_W-1:0];
  assign spare_ptr_field = (wr_addr == RA_SPARE_PTR1) ? spare_ptr_t'(wr_data[SPARE1_FIELD_W-1:0])
      : wr_data[SPARE_FIELD_W-1:0];
  assign spare_ptr_write = (spare_ptr_field > spare_ptr_t'(BANK_SPARES)) ?
      spare_ptr_t'(BANK_SPARES) : spare_ptr_field;
  assign wr_ptr_bank = bank_t'(is_bank1(wr_addr));

  // A valid retirement entry whose bank and slot or bank and spare another
  // valid entry holds, or whose spare its bank has not claimed yet, is refused,
  // and so is a spare pointer that would hand out a spare a valid entry of its
  // bank holds. The register file hands us the written word and its address
  // from flops after a wait state, which leaves the cycle to these compares.
  logic spare_ptr_conflict;
  logic retire_refused;
  logic spare_ptr_refused;
  logic spare_ptr1_refused;

  always_comb begin
    retire_conflict = 1'b0;
    spare_ptr_conflict = 1'b0;
    for (int i = 0; i < SPARES; i++) begin
      if (retire_q[i].valid && (wr_retire != RETIRE_INDEX_W'(i))
          && (retire_bank[i] == wr_retire_bank)
          && ((retire_q[i].slot == wr_retire_entry.slot)
          || (retire_q[i].spare == wr_retire_entry.spare))) begin
        retire_conflict = 1'b1;
      end
      if (retire_q[i].valid && (spare_ptr_write <= spare_ptr_t'(retire_q[i].spare))
          && (retire_bank[i] == wr_ptr_bank)) begin
        spare_ptr_conflict = 1'b1;
      end
    end
  end

  assign retire_refused = is_retire(
      wr_addr[APB_ADDR_W-1:RETIRE_BLOCK_LSB]
  ) && wr_retire_entry.valid &&
      (retire_conflict || (spare_ptr_t'(wr_retire_entry.spare) >= spare_ptr_bank[bank_index(
      wr_retire_bank
  )]));
  assign spare_ptr_refused = (wr_addr == RA_SPARE_PTR) && spare_ptr_conflict;
  assign spare_ptr1_refused = is_bank1(wr_addr) && (wr_addr == RA_SPARE_PTR1) && spare_ptr_conflict;
  assign wl_reg_wr_err_o = wr_hit
      && (cfg_i.host_en || retire_refused || spare_ptr_refused || spare_ptr1_refused);
  assign wr_allowed = wr_hit && !wl_reg_wr_err_o;

  // Job completions. A retirement claims spares from its bank's pointer on and
  // retires the destination slot to the last of them: the entry of the bank and
  // slot when there is one, else the lowest-numbered invalid entry.
  typedef struct packed {
    slot_t slot;
    la_t   la;
  } visit_t;

  job_result_t result;
  bank_t result_bank;
  logic result_retire;
  logic result_move;
  logic result_save;
  logic result_restore;
  logic job_map_update;
  logic region_update;
  spare_ptr_t claim_end;
  spare_t claim_spare;
  logic [SPARES-1:0] retire_valid;
  logic [SPARES-1:0] result_hit;
  logic [SPARES-1:0] first_free;
  logic [SPARES-1:0] result_target;
  retire_entry_t result_entry;
  visit_t visit_q;

  assign result = pv_job_result_i;
  assign result_bank = (BANKS > 1) ? result.bank : '0;
  assign claim_end = spare_ptr_bank[bank_index(result_bank)] + spare_ptr_t'(result.spares);
  assign claim_spare = spare_t'(claim_end - 1'b1);
  assign result_retire = result.valid && (result.spares != '0)
      && (claim_end <= spare_ptr_t'(BANK_SPARES));
  assign result_move = result.valid && (result.kind == JOB_MOVE);
  assign result_save = result.valid && (result.kind == JOB_PATROL) && result.saved;
  assign result_restore = result.valid && (result.kind == JOB_RESTORE);
  assign job_map_update = result_retire || result_move || result_save || result_restore;
  assign region_update = scrub_wl_region_i.valid;

  always_comb begin
    for (int i = 0; i < SPARES; i++) begin
      retire_valid[i] = retire_q[i].valid;
      result_hit[i]   = retire_q[i].valid && (retire_q[i].slot == result.slot)
          && (retire_bank[i] == result_bank);
    end
  end

  // Lowest invalid entry: invalid, with every entry below it valid
  // The running AND over the entries below is a log-depth prefix tree. Written
  // as a chain, it stays a chain in synthesis and misses the clock.
  logic [SPARES-1:0] valid_below;

  always_comb begin
    valid_below = {retire_valid[SPARES-2:0], 1'b1};
    for (int span = 1; span < SPARES; span = span * 2) begin
      for (int i = SPARES - 1; i >= span; i--) begin
        valid_below[i] = valid_below[i] & valid_below[i-span];
      end
    end
  end

  assign first_free = valid_below & ~retire_valid;

  assign result_target = (|result_hit) ? result_hit : first_free;
  assign result_entry = '{valid: 1'b1, spare: claim_spare, slot: result.slot};

  // Start, gap and spare pointer of each bank. A job changes only its own
  // bank's registers.
  localparam logic [BANKS_MAX-1:0][APB_ADDR_W-1:2] RA_START_BANK = {RA_START1, RA_START};
  localparam logic [BANKS_MAX-1:0][APB_ADDR_W-1:2] RA_GAP_BANK = {RA_GAP1, RA_GAP};
  localparam logic [BANKS_MAX-1:0][APB_ADDR_W-1:2] RA_SPARE_PTR_BANK = {
    RA_SPARE_PTR1, RA_SPARE_PTR
  };

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic start_apb_write;
    logic gap_apb_write;
    logic spare_ptr_apb_write;
    logic move_done;
    logic retire_done;
    logic [START_W-1:0] start_inc;

    assign start_apb_write = wr_allowed && (wr_addr == RA_START_BANK[b]);
    assign gap_apb_write = wr_allowed && (wr_addr == RA_GAP_BANK[b]);
    assign spare_ptr_apb_write = wr_allowed && (wr_addr == RA_SPARE_PTR_BANK[b]);
    assign move_done = result_move && (result_bank == bank_t'(b));
    assign retire_done = result_retire && (result_bank == bank_t'(b));

    // A wrap move advances START within the bank's lines
    assign start_inc = start_bank[b][START_W-1:0] + 1'b1;

    lzf_reg #(
        .T(la_t)
    ) u_start (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (start_apb_write || (move_done && (gap_bank[b] == '0))),
        .d    (start_apb_write ? start_write : la_t'(start_inc)),
        .q    (start_bank[b])
    );

    lzf_reg #(
        .T          (slot_t),
        .RESET_VALUE(slot_t'(BANK_LINES))
    ) u_gap (
        .clk(clk),
        .rst_n(rst_n),
        .en(gap_apb_write || move_done),
        .d    (gap_apb_write ? gap_write :
               ((gap_bank[b] == '0) ? slot_t'(BANK_LINES) : gap_bank[b] - 1'b1)),
        .q(gap_bank[b])
    );

    lzf_reg #(
        .T(spare_ptr_t)
    ) u_spare_ptr (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (spare_ptr_apb_write || retire_done),
        .d    (spare_ptr_apb_write ? spare_ptr_write : claim_end),
        .q    (spare_ptr_bank[b])
    );
  end

  // REWRITE record. A save records the bank of its visit.
  logic rewrite_write;

  assign rewrite_write = wr_allowed && (wr_addr == RA_REWRITE);

  lzf_reg #(
      .T(rewrite_t)
  ) u_rewrite (
      .clk(clk),
      .rst_n(rst_n),
      .en(rewrite_write || result_save || result_restore),
      .d(rewrite_write ?
      '{valid: wr_data[REWRITE_VALID_BIT], slot: wr_data[SLOT_W-1:0]}
      :
      '{valid: result_save, slot: result_save ? visit_q.slot : rewrite_q.slot}
      ),
      .q(rewrite_q)
  );

  if (BANKS > 1) begin : g_rewrite_bank
    lzf_reg #(
        .T(bank_t)
    ) u_rewrite_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (rewrite_write || result_save),
        .d    (rewrite_write ? bank_t'(wr_data[REWRITE_BANK_BIT]) : la_bank(visit_q.la, BANKS)),
        .q    (rewrite_bank)
    );
  end else begin : g_rewrite_one
    assign rewrite_bank = '0;
  end

  // Slot and line of the patrol job in flight, for its REWRITE record
  lzf_reg #(
      .T(visit_t)
  ) u_visit (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (arb_wl_maint_start_i && (wl_arb_maint_o.kind == JOB_PATROL)),
      .d    ('{slot: wl_arb_maint_o.src.slot, la: wl_arb_maint_o.la}),
      .q    (visit_q)
  );

  // Region table. A migration start sets t=4 and MIGRATE together, its end
  // clears MIGRATE.
  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    logic apb_en;
    logic scrub_en;
    region_entry_t scrub_entry;

    assign apb_en = wr_allowed && is_region(
        wr_addr[APB_ADDR_W-1:REGION_BLOCK_LSB]
    ) && (wr_region == REGION_INDEX_W'(r));
    assign scrub_en = region_update && (scrub_wl_region_i.region == region_t'(r));
    assign scrub_entry = (scrub_wl_region_i.op == REGION_MIGRATE_START) ?
        '{migrate: 1'b1, fmt: FMT_T4} :
        '{migrate: 1'b0, fmt: region_q[r].fmt};

    lzf_reg #(
        .T(region_entry_t)
    ) u_region (
        .clk(clk),
        .rst_n(rst_n),
        .en(apb_en || scrub_en),
        .d(apb_en ?
        '{migrate: wr_data[REGION_MIGRATE_BIT], fmt: fmt_e'(wr_data[REGION_FORMAT_BIT])}
        : scrub_entry),
        .q(region_q[r])
    );
  end

  // Retirement table. The bank of each entry is kept with two banks only.
  for (genvar e = 0; e < SPARES; e++) begin : g_retire
    logic apb_en;
    logic job_en;

    assign apb_en = wr_allowed && is_retire(
        wr_addr[APB_ADDR_W-1:RETIRE_BLOCK_LSB]
    ) && (wr_retire == RETIRE_INDEX_W'(e));
    assign job_en = result_retire && result_target[e];

    lzf_reg #(
        .T(retire_entry_t)
    ) u_retire (
        .clk(clk),
        .rst_n(rst_n),
        .en(apb_en || job_en),
        .d(apb_en ? wr_retire_entry : result_entry),
        .q(retire_q[e])
    );

    if (BANKS > 1) begin : g_bank
      lzf_reg #(
          .T(bank_t)
      ) u_retire_bank (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (apb_en || job_en),
          .d    (apb_en ? wr_retire_bank : result_bank),
          .q    (retire_bank[e])
      );
    end else begin : g_one
      assign retire_bank[e] = '0;
    end
  end

  // Map sequence. A job completion is one change whatever it changed, and a
  // region command in the same cycle is a second one.
  typedef logic [MAP_SEQ_W-1:0] map_seq_t;

  lzf_reg #(
      .T(map_seq_t)
  ) u_map_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_map_update || region_update),
      .d    (map_seq_q + map_seq_t'(job_map_update) + map_seq_t'(region_update)),
      .q    (map_seq_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_map_change (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (job_map_update || region_update || map_change_q),
      .d    (job_map_update || region_update),
      .q    (map_change_q)
  );

  assign wl_lb_start_o = start_bank;
  assign wl_map_seq_o = map_seq_q;
  assign wl_map_change_o = map_change_q;
  assign wl_pv_spare_ptr_o = spare_ptr_bank;
  assign wl_scrub_gap_o = gap_bank;

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      wl_scrub_format_o[r]  = region_q[r].fmt;
      wl_scrub_migrate_o[r] = region_q[r].migrate;
    end
  end

  // Table views for the maintenance translation
  logic map_update;
  slot_t [SPARES-1:0] retire_slot;
  logic [SPARES-1:0][SPARE_W-1:0] retire_spare;
  logic [REGIONS-1:0] region_format;

  assign map_update = wr_allowed || job_map_update || region_update;

  always_comb begin
    for (int i = 0; i < SPARES; i++) begin
      retire_slot[i]  = retire_q[i].slot;
      retire_spare[i] = retire_q[i].spare;
    end
    for (int r = 0; r < REGIONS; r++) begin
      region_format[r] = region_q[r].fmt;
    end
  end

  lzf_maint_job #(
      .BANKS(BANKS)
  ) u_maint_job (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_en_i      (cfg_i.host_en),
      .map_sync_i     (cfg_i.map_sync),
      .map_ack_i      (cfg_i.map_ack),
      .gap_interval_i (cfg_i.gap_interval),
      .map_seq_i      (map_seq_q),
      .map_write_i    (wr_allowed),
      .result_i       (result),
      .start_i        (start_bank),
      .gap_i          (gap_bank),
      .rewrite_valid_i(rewrite_q.valid),
      .rewrite_bank_i (rewrite_bank),
      .rewrite_slot_i (rewrite_q.slot),
      .rewrite_write_i(rewrite_write),
      .save_done_i    (result_save),
      .save_la_i      (visit_q.la),
      .patrol_i       (scrub_arb_patrol_i),
      .map_update_i   (map_update),
      .retire_valid_i (retire_valid),
      .retire_bank_i  (retire_bank),
      .retire_slot_i  (retire_slot),
      .retire_spare_i (retire_spare),
      .region_format_i(region_format),
      .maint_first_o  (wl_arb_maint_first_o),
      .rewrite_la_o   (wl_arb_rewrite_la_o),
      .maint_job_o    (wl_arb_maint_o)
  );

  assign wl_arb_rewrite_valid_o = rewrite_q.valid;

  // Decision cycle: rotate by START
  // The arbiter picks the AXI read late in the cycle, after the burst checks, so
  // both sums are registered and the pick is applied in the grant cycle. With one
  // register, synthesis shares a single adder behind the pick. The job's sum
  // comes from the line buffer, and the retry's is added here, so the arbiter's
  // choice between them only selects a finished sum.
  typedef struct packed {
    logic host;
    la_t  host_sum;
    la_t  other_sum;
  } pre_sum_t;

  pre_sum_t pre_sum_q;

  // The AR's LA reaches us late in the cycle, so the sums use a parallel-prefix
  // carry rather than the ripple adder that synthesis builds at its default effort.
  function automatic la_t add_la(la_t a, la_t b);
    la_t carry_generate;
    la_t carry_propagate;
    la_t generate_next;
    la_t propagate_next;

    carry_generate  = a & b;
    carry_propagate = a ^ b;
    for (int span = 1; span < LA_W; span = span * 2) begin
      generate_next  = carry_generate;
      propagate_next = carry_propagate;
      for (int i = span; i < LA_W; i++) begin
        generate_next[i]  = carry_generate[i] | (carry_propagate[i] & carry_generate[i-span]);
        propagate_next[i] = carry_propagate[i] & carry_propagate[i-span];
      end
      carry_generate  = generate_next;
      carry_propagate = propagate_next;
    end
    return (a ^ b) ^ {carry_generate[LA_W-2:0], 1'b0};
  endfunction

  // LA + START of the line's bank. With two banks the sum wraps within the
  // bank's lines and keeps the bank bit, and the AR's bank bit only picks one
  // of two finished sums.
  function automatic la_t bank_sum(la_t la, la_t start);
    la_t sum;

    sum = add_la(la, start);
    if (BANKS > 1) begin
      sum[BANK_LA_BIT] = la[BANK_LA_BIT];
    end
    return sum;
  endfunction

  la_t [BANKS-1:0] host_sum_bank;
  la_t host_sum;
  la_t slot_sum;

  for (genvar b = 0; b < BANKS; b++) begin : g_host_sum
    assign host_sum_bank[b] = bank_sum(rd_wl_host_la_i, start_bank[b]);
  end

  assign host_sum = host_sum_bank[bank_index(la_bank(rd_wl_host_la_i, BANKS))];
  assign slot_sum = bank_sum(
      arb_wl_slot_la_i, start_bank[bank_index(la_bank(arb_wl_slot_la_i, BANKS))]
  );

  lzf_reg #(
      .T(pre_sum_t)
  ) u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .en(arb_wl_pre_valid_i),
      .d(
      '{
          host: arb_wl_pre_host_i,
          host_sum: host_sum,
          other_sum: arb_wl_pre_retry_i ? slot_sum : lb_wl_job_sum_i
      }
      ),
      .q(pre_sum_q)
  );

  assign sum_grant = pre_sum_q.host ? pre_sum_q.host_sum : pre_sum_q.other_sum;

  // Grant cycle: skip the gap
  // Both registered sums are compared with their bank's GAP, in halves, and give
  // their region for both outcomes before the pick, so the pick and the compare
  // only select on the way to the reference lookup.
  localparam int unsigned GAP_SPLIT = 8;

  // Base slot of a sum within its bank
  function automatic la_t base_of(la_t sum);
    la_t base;

    base = sum;
    if (BANKS > 1) begin
      base[BANK_LA_BIT] = 1'b0;
    end
    return base;
  endfunction

  function automatic logic is_past_gap(la_t sum, slot_t gap);
    logic high_gt;
    logic high_eq;
    logic low_ge;

    high_gt = sum[LA_W-1:GAP_SPLIT] > gap[LA_W-1:GAP_SPLIT];
    high_eq = sum[LA_W-1:GAP_SPLIT] == gap[LA_W-1:GAP_SPLIT];
    low_ge  = sum[GAP_SPLIT-1:0] >= gap[GAP_SPLIT-1:0];
    return !gap[SLOT_W-1] && (high_gt || (high_eq && low_ge));
  endfunction

  // The slot past the last line belongs to the bank's last region, so the
  // region of slot + 1 is a saturating increment
  function automatic region_t region_of(la_t sum, logic past_gap);
    region_t region;
    logic    last;

    region = sum[REGION_SHIFT+:REGION_W];
    last   = (region == LAST_REGION);
    if (BANKS > 1) begin
      region = {sum[BANK_LA_BIT], sum[REGION_SHIFT+:REGION_W-1]};
      last   = &sum[REGION_SHIFT+:REGION_W-1];
    end
    if (past_gap && (&sum[REGION_SHIFT-1:0]) && !last) begin
      region = region + 1'b1;
    end
    return region;
  endfunction

  logic past_host;
  logic past_other;
  logic past_gap;
  bank_t bank_grant;
  slot_t slot_plain;
  slot_t slot_inc;
  slot_t slot_grant;
  region_t region_grant;
  logic [SPARES-1:0] retire_hit_grant;
  spare_t spare_grant;
  logic retired_grant;

  assign past_host = is_past_gap(
      base_of(pre_sum_q.host_sum), gap_bank[bank_index(la_bank(pre_sum_q.host_sum, BANKS))]
  );
  assign past_other = is_past_gap(
      base_of(pre_sum_q.other_sum), gap_bank[bank_index(la_bank(pre_sum_q.other_sum, BANKS))]
  );
  assign past_gap = pre_sum_q.host ? past_host : past_other;
  assign region_grant = pre_sum_q.host ? region_of(
      pre_sum_q.host_sum, past_host
  ) : region_of(
      pre_sum_q.other_sum, past_other
  );

  assign bank_grant = la_bank(sum_grant, BANKS);
  assign slot_plain = {1'b0, base_of(sum_grant)};
  assign slot_inc = slot_plain + slot_t'(1);
  assign slot_grant = ({SLOT_W{past_gap}} & slot_inc) | ({SLOT_W{!past_gap}} & slot_plain);

  // Retirement CAM, on the bank and the slot
  always_comb begin
    spare_grant = '0;
    for (int i = 0; i < SPARES; i++) begin
      retire_hit_grant[i] = retire_q[i].valid && (retire_q[i].slot == slot_grant);
      retire_hit_grant[i] = retire_hit_grant[i] && (retire_bank[i] == bank_grant);
      spare_grant |= retire_hit_grant[i] ? retire_q[i].spare : '0;
    end
  end

  assign retired_grant = |retire_hit_grant;

  assign wl_xlate_o = '{
          bank: bank_grant,
          slot: slot_grant,
          row: retired_grant ? SPARE_ROW_BASE + row_t'(spare_grant) : slot_grant,
          region: region_grant,
          fmt: region_q[region_grant].fmt,
          retired: retired_grant
      };

  // Register readback
  word_addr_t rd_addr;
  retire_entry_t rd_retire;
  bank_t rd_retire_bank;
  region_entry_t rd_region;

  assign rd_addr = reg_unit_addr_i;
  assign rd_retire = retire_q[rd_addr[2+:RETIRE_INDEX_W]];
  assign rd_retire_bank = retire_bank[rd_addr[2+:RETIRE_INDEX_W]];
  assign rd_region = region_q[rd_addr[2+:REGION_INDEX_W]];
  assign wl_reg_hit_o = is_map(rd_addr);

  always_comb begin
    wl_reg_rdata_o = '0;
    if (rd_addr == RA_START) begin
      wl_reg_rdata_o[LA_W-1:0] = start_q;
    end else if (rd_addr == RA_GAP) begin
      wl_reg_rdata_o[SLOT_W-1:0] = gap_q;
    end else if (rd_addr == RA_SPARE_PTR) begin
      wl_reg_rdata_o[SPARE_PTR_W-1:0] = spare_ptr_q;
    end else if (rd_addr == RA_REWRITE) begin
      wl_reg_rdata_o[REWRITE_VALID_BIT] = rewrite_q.valid;
      wl_reg_rdata_o[REWRITE_BANK_BIT] = rewrite_bank;
      wl_reg_rdata_o[SLOT_W-1:0] = rewrite_q.slot;
    end else if (is_bank1(rd_addr)) begin
      if (rd_addr == RA_START1) begin
        wl_reg_rdata_o[LA_W-1:0] = start_bank[BANKS-1];
      end else if (rd_addr == RA_GAP1) begin
        wl_reg_rdata_o[SLOT_W-1:0] = gap_bank[BANKS-1];
      end else begin
        wl_reg_rdata_o[SPARE_PTR_W-1:0] = spare_ptr_bank[BANKS-1];
      end
    end else if (is_region(rd_addr[APB_ADDR_W-1:REGION_BLOCK_LSB])) begin
      wl_reg_rdata_o[REGION_FORMAT_BIT]  = rd_region.fmt;
      wl_reg_rdata_o[REGION_MIGRATE_BIT] = rd_region.migrate;
    end else if (is_retire(rd_addr[APB_ADDR_W-1:RETIRE_BLOCK_LSB])) begin
      wl_reg_rdata_o[RETIRE_VALID_BIT] = rd_retire.valid;
      wl_reg_rdata_o[RETIRE_BANK_BIT] = rd_retire_bank;
      wl_reg_rdata_o[RETIRE_SPARE_LSB+:SPARE_W] = rd_retire.spare;
      wl_reg_rdata_o[SLOT_W-1:0] = rd_retire.slot;
    end
  end

  // Configuration fields for other units, and result fields for the telemetry
  logic unused_inputs;

  assign unused_inputs = ^{cfg_i, result.la, result.src_uncorr, result.write_fail};

endmodule
