// Map registers of the wear leveler and their APB side.
//
// We hold START, GAP and SPARE_PTR of each bank, the REWRITE record, the
// region table and the retirement table. Software writes them over APB only
// while host access is off, and a write that would break the retirement table
// is refused with the write error. Line jobs change them through the job
// inputs when they complete, and scrub commands change region formats.
module lzf_map_regs
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      host_en_i,
    input  map_wr_t                                   reg_unit_wr_i,
    input  logic        [APB_ADDR_W-1:2]              reg_unit_addr_i,
    output logic        [APB_DATA_W-1:0]              wl_reg_rdata_o,
    output logic                                      wl_reg_hit_o,
    output logic                                      wl_reg_wr_err_o,
    input  region_cmd_t                               scrub_wl_region_i,
    input  bank_t                                     job_bank_i,
    input  logic                                      job_move_i,
    input  logic                                      job_retire_i,
    input  logic        [    SPARES-1:0]              job_target_i,
    input  slot_t                                     job_slot_i,
    input  logic        [   SPARE_W-1:0]              job_spare_i,
    input  logic        [     SPARE_W:0]              job_claim_end_i,
    input  logic                                      job_save_i,
    input  logic                                      job_restore_i,
    input  slot_t                                     save_slot_i,
    input  bank_t                                     save_bank_i,
    output logic                                      map_write_o,
    output logic                                      rewrite_write_o,
    output la_t         [     BANKS-1:0]              start_o,
    output slot_t       [     BANKS-1:0]              gap_o,
    output logic        [     BANKS-1:0][  SPARE_W:0] spare_ptr_o,
    output logic                                      rewrite_valid_o,
    output bank_t                                     rewrite_bank_o,
    output slot_t                                     rewrite_slot_o,
    output logic        [    SPARES-1:0]              retire_valid_o,
    output bank_t       [    SPARES-1:0]              retire_bank_o,
    output slot_t       [    SPARES-1:0]              retire_slot_o,
    output logic        [    SPARES-1:0][SPARE_W-1:0] retire_spare_o,
    output logic        [   REGIONS-1:0]              region_format_o,
    output logic        [   REGIONS-1:0]              region_migrate_o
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

  // Map sizes of one bank
  localparam int unsigned BANK_LINES = bank_lines(BANKS);
  localparam int unsigned BANK_SPARES = bank_spares(BANKS);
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
      && (host_en_i || retire_refused || spare_ptr_refused || spare_ptr1_refused);
  assign wr_allowed = wr_hit && !wl_reg_wr_err_o;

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
    assign move_done = job_move_i && (job_bank_i == bank_t'(b));
    assign retire_done = job_retire_i && (job_bank_i == bank_t'(b));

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
        .d    (spare_ptr_apb_write ? spare_ptr_write : job_claim_end_i),
        .q    (spare_ptr_bank[b])
    );
  end

  // REWRITE record. A save records the slot and bank of its visit.
  logic rewrite_write;

  assign rewrite_write = wr_allowed && (wr_addr == RA_REWRITE);

  lzf_reg #(
      .T(rewrite_t)
  ) u_rewrite (
      .clk(clk),
      .rst_n(rst_n),
      .en(rewrite_write || job_save_i || job_restore_i),
      .d(rewrite_write ?
      '{valid: wr_data[REWRITE_VALID_BIT], slot: wr_data[SLOT_W-1:0]}
      :
      '{valid: job_save_i, slot: job_save_i ? save_slot_i : rewrite_q.slot}
      ),
      .q(rewrite_q)
  );

  if (BANKS > 1) begin : g_rewrite_bank
    lzf_reg #(
        .T(bank_t)
    ) u_rewrite_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (rewrite_write || job_save_i),
        .d    (rewrite_write ? bank_t'(wr_data[REWRITE_BANK_BIT]) : save_bank_i),
        .q    (rewrite_bank)
    );
  end else begin : g_rewrite_one
    logic unused_save_bank;

    assign unused_save_bank = ^save_bank_i;
    assign rewrite_bank = '0;
  end

  // Region table. A migration start sets t=4 and MIGRATE together, its end
  // clears MIGRATE.
  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    logic apb_en;
    logic scrub_en;
    region_entry_t scrub_entry;

    assign apb_en = wr_allowed && is_region(
        wr_addr[APB_ADDR_W-1:REGION_BLOCK_LSB]
    ) && (wr_region == REGION_INDEX_W'(r));
    assign scrub_en = scrub_wl_region_i.valid && (scrub_wl_region_i.region == region_t'(r));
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
  retire_entry_t job_entry;

  assign job_entry = '{valid: 1'b1, spare: job_spare_i, slot: job_slot_i};

  for (genvar e = 0; e < SPARES; e++) begin : g_retire
    logic apb_en;
    logic job_en;

    assign apb_en = wr_allowed && is_retire(
        wr_addr[APB_ADDR_W-1:RETIRE_BLOCK_LSB]
    ) && (wr_retire == RETIRE_INDEX_W'(e));
    assign job_en = job_retire_i && job_target_i[e];

    lzf_reg #(
        .T(retire_entry_t)
    ) u_retire (
        .clk(clk),
        .rst_n(rst_n),
        .en(apb_en || job_en),
        .d(apb_en ? wr_retire_entry : job_entry),
        .q(retire_q[e])
    );

    if (BANKS > 1) begin : g_bank
      lzf_reg #(
          .T(bank_t)
      ) u_retire_bank (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (apb_en || job_en),
          .d    (apb_en ? wr_retire_bank : job_bank_i),
          .q    (retire_bank[e])
      );
    end else begin : g_one
      assign retire_bank[e] = '0;
    end
  end

  // Table views for the translation and the line jobs
  assign map_write_o = wr_allowed;
  assign rewrite_write_o = rewrite_write;
  assign start_o = start_bank;
  assign gap_o = gap_bank;
  assign spare_ptr_o = spare_ptr_bank;
  assign rewrite_valid_o = rewrite_q.valid;
  assign rewrite_bank_o = rewrite_bank;
  assign rewrite_slot_o = rewrite_q.slot;
  assign retire_bank_o = retire_bank;

  always_comb begin
    for (int i = 0; i < SPARES; i++) begin
      retire_valid_o[i] = retire_q[i].valid;
      retire_slot_o[i]  = retire_q[i].slot;
      retire_spare_o[i] = retire_q[i].spare;
    end
    for (int r = 0; r < REGIONS; r++) begin
      region_format_o[r]  = region_q[r].fmt;
      region_migrate_o[r] = region_q[r].migrate;
    end
  end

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

endmodule
