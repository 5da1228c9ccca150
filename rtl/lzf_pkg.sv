// Widths, fields and shared types of the controller
package lzf_pkg;

  // Line and cell geometry
  localparam int unsigned CELLS = 292;
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned LEVELS_W = CELLS * LEVEL_W;
  localparam int unsigned DATA_CELLS = 256;
  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned BEAT_BITS = 64;
  localparam int unsigned BEAT_BYTES = 8;
  localparam int unsigned BEATS = 8;
  localparam int unsigned BEAT_W = 3;
  localparam int unsigned FLAGS = 8;
  localparam int unsigned SUBBLOCK_CELLS = 32;

  // Odd half: SEC-DED (275,265), check bit k in the odd bit of cell 265+k
  localparam int unsigned ODD_K = 265;
  localparam int unsigned ODD_N = 275;
  localparam int unsigned ODD_R = 10;
  localparam int unsigned ODD_FLAG_CELL = 256;
  localparam int unsigned ODD_FMT_CELL = 264;
  localparam int unsigned ODD_CHECK_CELL = 265;

  // Even half: BCH over GF(2^9), check bit j in the even bit of cell 256+j
  localparam int unsigned GF_M = 9;
  localparam int unsigned GF_N = 511;
  localparam logic [GF_M:0] GF_PRIM_POLY = 10'h211;
  localparam int unsigned BCH_K = 256;
  localparam int unsigned BCH_T_MAX = 4;
  localparam int unsigned BCH_N_T2 = 274;
  localparam int unsigned BCH_N_T4 = 292;
  localparam int unsigned BCH_R_T2 = 18;
  localparam int unsigned BCH_R_T4 = 36;
  localparam logic [BCH_R_T2:0] BCH_GEN_T2 = 19'h495c9;
  localparam logic [BCH_R_T4:0] BCH_GEN_T4 = 37'h1c_c2b9_89a1;
  localparam int unsigned BCH_CHECK_CELL = 256;
  localparam int unsigned EVEN_SPLIT_CELL = 274;

  // Address map
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_ADDR_W = 21;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = 8;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LA_W = 15;
  localparam int unsigned LINES = 32768;
  localparam int unsigned SLOT_W = 16;
  localparam int unsigned GAP_RESET = 32768;
  localparam int unsigned ROW_W = 16;
  localparam int unsigned SPARES = 64;
  localparam int unsigned SPARE_W = 6;
  localparam int unsigned SPARE_BASE = 32769;
  localparam int unsigned ROWS = 32833;
  localparam int unsigned REGIONS = 32;
  localparam int unsigned REGION_W = 5;
  localparam int unsigned REGION_SHIFT = 10;

  // Banks. With two banks LA bit 14 selects the bank, and each bank holds half the lines, spares
  // and regions of the one-bank map. Widths stay those of one bank.
  localparam int unsigned BANKS_MAX = 2;
  localparam int unsigned BANK_W = 1;
  localparam int unsigned BANK_LA_BIT = LA_W - 1;
  localparam int unsigned PARK_LIMIT = 4;

  // Queues
  localparam int unsigned RD_SLOTS = 8;
  localparam int unsigned RD_SLOT_W = 3;
  // R beats owed by the read slots, with room for eight bursts of 256 beats
  localparam int unsigned RD_WORK_W = 12;
  localparam int unsigned WR_SLOTS = 4;
  localparam int unsigned WR_SLOT_W = 2;
  localparam int unsigned LB_ENTRIES = 4;
  localparam int unsigned LB_IDX_W = 2;

  // Read references and ladder
  localparam int unsigned REF_W = 6;
  localparam int unsigned REF_TABLE_ENTRIES = 16;
  localparam int unsigned BUCKETS = 4;
  localparam int unsigned LADDER_STEPS_MAX = 8;
  localparam int unsigned LADDER_W = 4;
  localparam int unsigned AGE_W = 16;
  localparam int unsigned PCOUNT_W = 24;

  // Current port
  localparam int unsigned UNITS_W = 8;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned MAP_SEQ_W = 16;

  // Basic vectors
  typedef logic [LA_W-1:0] la_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [REGION_W-1:0] region_t;
  typedef logic [LEVELS_W-1:0] levels_t;
  typedef logic [CELLS-1:0] cell_mask_t;
  typedef logic [LINE_BITS-1:0] line_t;
  typedef logic [LINE_BYTES-1:0] byte_mask_t;
  typedef logic [FLAGS-1:0] flags_t;
  typedef logic [REF_W-1:0] ref_code_t;
  typedef logic [UNITS_W-1:0] units_t;
  typedef logic [RD_SLOT_W-1:0] rd_slot_t;
  typedef logic [LB_IDX_W-1:0] lb_idx_t;
  typedef logic [LADDER_W-1:0] ladder_step_t;
  typedef logic [BANK_W-1:0] bank_t;

  // Cell levels as seen on the macro port
  typedef enum logic [LEVEL_W-1:0] {
    LVL_RESET = 2'b00,
    LVL_01    = 2'b01,
    LVL_10    = 2'b10,
    LVL_SET   = 2'b11
  } level_e;

  // Code strength, as stored in the format bit
  typedef enum logic {
    FMT_T2 = 1'b0,
    FMT_T4 = 1'b1
  } fmt_e;

  // Three read references: r0 between levels 11 and 10, r1 between 10 and 01, r2 between 01 and 00
  typedef struct packed {
    ref_code_t r2;
    ref_code_t r1;
    ref_code_t r0;
  } ref_set_t;

  // Signed ladder offsets, one per reference
  typedef struct packed {
    logic signed [REF_W-1:0] d2;
    logic signed [REF_W-1:0] d1;
    logic signed [REF_W-1:0] d0;
  } ref_offset_t;

  // Macro port operation and pulse kind
  typedef enum logic {
    MOP_SENSE = 1'b0,
    MOP_PULSE = 1'b1
  } macro_op_e;

  typedef enum logic [1:0] {
    PK_RESET = 2'd0,
    PK_SET   = 2'd1,
    PK_PSET  = 2'd2
  } pulse_kind_e;

  // Who consumes a sense result
  typedef enum logic [1:0] {
    SRC_HOST   = 2'd0,
    SRC_JOB    = 2'd1,
    SRC_VERIFY = 2'd2
  } sense_src_e;

  typedef struct packed {
    sense_src_e   src;
    rd_slot_t     slot;
    fmt_e         fmt;
    ladder_step_t step;
  } sense_tag_t;

  // Sense command toward the macro port
  typedef struct packed {
    logic       valid;
    bank_t      bank;
    row_t       row;
    ref_set_t   refs;
    sense_tag_t tag;
  } sense_cmd_t;

  // Pulse command toward the macro port
  typedef struct packed {
    logic        valid;
    bank_t       bank;
    row_t        row;
    pulse_kind_e kind;
    cell_mask_t  mask;
  } pulse_cmd_t;

  // Pause state of the running line job toward the arbiter, all from flops. point: the job is
  // between two commands of its program part with no sense owed; a pulse still on the port is
  // left to the port's issue-ok. current_wait: the job waits for its current grant or for the
  // next pulse group to be built. command: the job's next command waits for the port. stream: the
  // job's next command is a stream sense (a source sense or its ladder step) that waits for the port.
  typedef struct packed {
    logic point;
    logic current_wait;
    logic command;
    logic stream;
  } job_pause_t;

  // Pause state of the current scheduler toward the sequencer
  typedef struct packed {
    logic current_wait;
    logic command;
  } cs_pause_t;

  // Captured sense, broadcast by the macro port
  typedef struct packed {
    logic       valid;
    sense_tag_t tag;
    levels_t    levels;
  } sense_res_t;

  // Decode status of one half
  typedef enum logic [1:0] {
    HALF_CLEAN  = 2'd0,
    HALF_CORR   = 2'd1,
    HALF_UNCORR = 2'd2
  } half_status_e;

  typedef struct packed {
    logic         valid;
    sense_tag_t   tag;
    half_status_e odd_status;
    half_status_e even_status;
    logic [2:0]   even_bits;
    fmt_e         fmt;
    flags_t       flags;
    logic         solved;
    line_t        data;
  } dec_res_t;

  // Encoder request and result
  typedef struct packed {
    logic   valid;
    fmt_e   fmt;
    flags_t flags;
    line_t  data;
  } enc_req_t;

  typedef struct packed {
    logic    valid;
    levels_t levels;
  } enc_res_t;

  // Translation of one logical line. slot and row are numbered within the bank.
  typedef struct packed {
    bank_t   bank;
    slot_t   slot;
    row_t    row;
    region_t region;
    fmt_e    fmt;
    logic    retired;
  } xlate_t;

  // Line jobs. A patrol job visits a slot and, when the line needs a rewrite, saves it into the
  // gap row; the restore job copies the gap row back into the slot.
  typedef enum logic [1:0] {
    JOB_HOST    = 2'd0,
    JOB_MOVE    = 2'd1,
    JOB_PATROL  = 2'd2,
    JOB_RESTORE = 2'd3
  } job_kind_e;

  // Oldest ready program job of the line buffer
  typedef struct packed {
    logic    valid;
    lb_idx_t entry;
    la_t     la;
    logic    partial;
  } lb_job_t;

  // Job handed to the sequencer at grant. xl is the destination (the host row, the gap row of a
  // move or patrol save, slot S of a restore) with the format the line is written in; src is the
  // row read by a move, patrol or restore, with its region for the read references.
  typedef struct packed {
    logic      valid;
    job_kind_e kind;
    lb_idx_t   entry;
    la_t       la;
    xlate_t    xl;
    xlate_t    src;
    logic      rewrite_all;
    logic      migrating;
  } job_grant_t;

  // Job completion toward the line buffer and the write slots. With map_hold set the job changed
  // the map under MAP_SYNC, and its B responses wait until MAP_ACK covers that change.
  typedef struct packed {
    logic    valid;
    lb_idx_t entry;
    logic    slverr;
    logic    map_hold;
  } job_done_t;

  localparam int unsigned RERUNS_MAX = 2;
  localparam int unsigned RERUN_W = 2;
  localparam int unsigned RESID_W = 9;

  // Outcome of every line job, in its done cycle, toward the map, the arbiter and the patrol.
  // programmed is set when the job programmed a row (not after a failed fill read or a patrol
  // visit without rewrite). spares is the number of spares the job claimed from SPARE_PTR, and
  // its destination slot retires to the last of them.
  typedef struct packed {
    logic               valid;
    job_kind_e          kind;
    bank_t              bank;
    la_t                la;
    slot_t              slot;
    logic               programmed;
    logic [RERUN_W-1:0] spares;
    logic               src_uncorr;
    logic               saved;
    logic               write_fail;
  } job_result_t;

  // A line whose array content a job changed, so reads of it restart their ladder
  typedef struct packed {
    logic valid;
    la_t  la;
  } line_event_t;

  // Residual stuck cells of a program that ended with any, toward the residual log
  typedef struct packed {
    logic               valid;
    la_t                la;
    logic [RESID_W-1:0] odd_count;
    logic [RESID_W-1:0] even_count;
    flags_t             flips;
  } resid_event_t;

  // Patrol visit requested by the scrub unit, held until the arbiter takes it
  typedef struct packed {
    logic  valid;
    bank_t bank;
    slot_t slot;
    logic  rewrite_all;
    logic  migrating;
  } patrol_req_t;

  // Region map change requested by the scrub unit
  typedef enum logic {
    REGION_MIGRATE_START = 1'b0,
    REGION_MIGRATE_DONE  = 1'b1
  } region_op_e;

  typedef struct packed {
    logic       valid;
    region_t    region;
    region_op_e op;
  } region_cmd_t;

  // Age written by the scrub unit at the end of a rewrite-all pass
  typedef struct packed {
    logic             valid;
    region_t          region;
    logic [AGE_W-1:0] age;
  } age_set_t;

  // Line buffer entry contents
  typedef struct packed {
    byte_mask_t mask;
    line_t      data;
  } lb_line_t;

  // Write-back of a fill-merged line into its entry
  typedef struct packed {
    logic    valid;
    lb_idx_t entry;
    line_t   data;
  } lb_fill_t;

  // Host read toward the arbiter
  typedef struct packed {
    logic         valid;
    rd_slot_t     slot;
    la_t          la;
    ladder_step_t step;
  } rd_sense_req_t;

  // Retry or parked read taken by the arbiter, whose LA + START the map selects
  typedef struct packed {
    logic  park;
    bank_t bank;
  } slot_pick_t;

  // Program count update
  typedef struct packed {
    logic    valid;
    region_t region;
  } region_event_t;

  // Telemetry events from the read side
  typedef struct packed {
    logic                  valid;
    logic [AXI_ADDR_W-1:0] addr;
    half_status_e          odd_status;
    half_status_e          even_status;
    logic [2:0]            even_bits;
  } rd_event_t;

  // Map register access from the register file
  typedef struct packed {
    logic                  write;
    logic [APB_ADDR_W-1:2] addr;
    logic [APB_DATA_W-1:0] wdata;
  } map_wr_t;

  // Software configuration
  typedef struct packed {
    logic [3:0] t_sense;
    logic [7:0] t_reset;
    logic [7:0] t_set;
    logic [7:0] t_pset;
    logic [7:0] t_pwrup;
  } cfg_timing_t;

  typedef struct packed {
    logic [3:0] set_max;
    logic [3:0] reset_max;
    logic [3:0] pset_max;
    logic [2:0] retire_odd;
    logic [2:0] retire_even;
  } cfg_pv_t;

  typedef struct packed {
    units_t reset_weight;
    units_t set_weight;
    units_t pset_weight;
    units_t max_request;
  } cfg_current_t;

  typedef struct packed {
    logic                               host_en;
    logic                               map_sync;
    logic                               scrub_pause;
    logic                               sleep_en;
    logic                               pd_en;
    logic [MAP_SEQ_W-1:0]               map_ack;
    cfg_timing_t                        timing;
    cfg_pv_t                            pv;
    cfg_current_t                       current;
    logic [7:0]                         read_run_limit;
    logic [7:0]                         pause_reads;
    logic [15:0]                        gap_interval;
    logic [15:0]                        scrub_idle;
    logic [2:0]                         refresh_bits;
    logic [1:0]                         refresh_age;
    logic [1:0]                         migrate_wear;
    logic                               migrate_off;
    logic [15:0]                        sleep_idle;
    logic [4:0]                         epoch_shift;
    logic [2:0][AGE_W-1:0]              age_thresh;
    logic [2:0][PCOUNT_W-1:0]           wear_thresh;
    ref_set_t [REF_TABLE_ENTRIES-1:0]   ref_table;
    ref_set_t                           verify_lo;
    ref_set_t                           verify_hi;
    logic [LADDER_W-1:0]                ladder_steps;
    ref_offset_t [LADDER_STEPS_MAX-1:0] ladder;
  } cfg_t;

  // Interrupt causes
  localparam int unsigned IRQ_W = 9;
  localparam int unsigned IRQ_MAP_CHANGE = 0;
  localparam int unsigned IRQ_UNCORR_READ = 1;
  localparam int unsigned IRQ_FILL_FAIL = 2;
  localparam int unsigned IRQ_RETIRE = 3;
  localparam int unsigned IRQ_WRITE_FAIL = 4;
  localparam int unsigned IRQ_LOG_OVERFLOW = 5;
  localparam int unsigned IRQ_SCRUB_UNCORR = 6;
  localparam int unsigned IRQ_MIGRATE_DONE = 7;
  localparam int unsigned IRQ_RESIDUAL = 8;

  // Register word addresses (byte address >> 2)
  localparam logic [APB_ADDR_W-1:2] RA_ID = 10'h000;
  localparam logic [APB_ADDR_W-1:2] RA_CTRL = 10'h001;
  localparam logic [APB_ADDR_W-1:2] RA_STATUS = 10'h002;
  localparam logic [APB_ADDR_W-1:2] RA_IRQ_STATUS = 10'h003;
  localparam logic [APB_ADDR_W-1:2] RA_IRQ_ENABLE = 10'h004;
  localparam logic [APB_ADDR_W-1:2] RA_MAP_SEQ = 10'h005;
  localparam logic [APB_ADDR_W-1:2] RA_MAP_ACK = 10'h006;
  localparam logic [APB_ADDR_W-1:2] RA_VERSION = 10'h007;
  localparam logic [APB_ADDR_W-1:2] RA_TIMING0 = 10'h008;
  localparam logic [APB_ADDR_W-1:2] RA_TIMING1 = 10'h009;
  localparam logic [APB_ADDR_W-1:2] RA_PV_LIMITS = 10'h00a;
  localparam logic [APB_ADDR_W-1:2] RA_CUR_WEIGHT = 10'h00b;
  localparam logic [APB_ADDR_W-1:2] RA_ARB = 10'h00c;
  localparam logic [APB_ADDR_W-1:2] RA_WEAR = 10'h00d;
  localparam logic [APB_ADDR_W-1:2] RA_SCRUB = 10'h00e;
  localparam logic [APB_ADDR_W-1:2] RA_SLEEP = 10'h00f;
  localparam logic [APB_ADDR_W-1:2] RA_EPOCH = 10'h010;
  localparam logic [APB_ADDR_W-1:2] RA_AGE_THRESH0 = 10'h011;
  localparam logic [APB_ADDR_W-1:2] RA_WEAR_THRESH0 = 10'h014;
  localparam logic [APB_ADDR_W-1:2] RA_VERIFY_LO = 10'h017;
  localparam logic [APB_ADDR_W-1:2] RA_VERIFY_HI = 10'h018;
  localparam logic [APB_ADDR_W-1:2] RA_LADDER_STEPS = 10'h019;
  localparam logic [APB_ADDR_W-1:2] RA_REF_TABLE0 = 10'h020;
  localparam logic [APB_ADDR_W-1:2] RA_LADDER0 = 10'h030;
  localparam logic [APB_ADDR_W-1:2] RA_START = 10'h040;
  localparam logic [APB_ADDR_W-1:2] RA_GAP = 10'h041;
  localparam logic [APB_ADDR_W-1:2] RA_SPARE_PTR = 10'h042;
  localparam logic [APB_ADDR_W-1:2] RA_REWRITE = 10'h043;
  localparam logic [APB_ADDR_W-1:2] RA_START1 = 10'h044;
  localparam logic [APB_ADDR_W-1:2] RA_GAP1 = 10'h045;
  localparam logic [APB_ADDR_W-1:2] RA_SPARE_PTR1 = 10'h046;
  localparam logic [APB_ADDR_W-1:2] RA_REGION0 = 10'h060;
  localparam logic [APB_ADDR_W-1:2] RA_RETIRE0 = 10'h080;
  localparam logic [APB_ADDR_W-1:2] RA_PCOUNT0 = 10'h0c0;
  localparam logic [APB_ADDR_W-1:2] RA_AGE0 = 10'h0e0;
  localparam logic [APB_ADDR_W-1:2] RA_CNT_CORR_ODD = 10'h100;
  localparam logic [APB_ADDR_W-1:2] RA_CNT_CORR_EVEN = 10'h101;
  localparam logic [APB_ADDR_W-1:2] RA_CNT_UNCORR_ODD = 10'h102;
  localparam logic [APB_ADDR_W-1:2] RA_CNT_UNCORR_EVEN = 10'h103;
  localparam logic [APB_ADDR_W-1:2] RA_LOG_STATUS = 10'h104;
  localparam logic [APB_ADDR_W-1:2] RA_LOG_POP = 10'h105;
  localparam logic [APB_ADDR_W-1:2] RA_RESID_STATUS = 10'h106;
  localparam logic [APB_ADDR_W-1:2] RA_RESID_POP = 10'h107;
  localparam logic [APB_ADDR_W-1:2] RA_RESID_TOTAL_ODD = 10'h108;
  localparam logic [APB_ADDR_W-1:2] RA_RESID_TOTAL_EVEN = 10'h109;
  localparam logic [APB_ADDR_W-1:2] RA_PAUSE_COUNT = 10'h10a;

  localparam logic [31:0] LZF_ID_VALUE = 32'h4c5a_4601;

  // Release in VERSION
  localparam logic [7:0] LZF_VERSION_MAJOR = 8'd1;
  localparam logic [7:0] LZF_VERSION_MINOR = 8'd2;

  // Ladder step references: each code moved by its signed offset, saturating at 0 and 63
  function automatic ref_code_t ladder_code(ref_code_t code, logic signed [REF_W-1:0] delta);
    logic signed [REF_W+1:0] sum;
    sum = $signed({2'b00, code}) + (REF_W + 2)'(delta);
    if (sum < 0) begin
      return '0;
    end else if (sum > $signed((REF_W + 2)'({REF_W{1'b1}}))) begin
      return '1;
    end
    return sum[REF_W-1:0];
  endfunction

  // Region of a start-gap slot: slot[15:10], with slot 32,768 in the last region
  function automatic region_t slot_region(slot_t slot);
    return slot[SLOT_W-1] ? region_t'(REGIONS - 1) : slot[REGION_SHIFT+:REGION_W];
  endfunction

  // Bank of a logical line
  function automatic bank_t la_bank(la_t la, int unsigned banks);
    return (banks > 1) ? bank_t'(la[BANK_LA_BIT]) : '0;
  endfunction

  // Parallel-prefix sum
  // Synthesis builds a ripple adder for a plain + at its default effort, which is too slow where
  // an operand arrives late. Narrower sums pass their operands zero-extended and keep the low
  // bits, and synthesis drops the unused upper carries.
  localparam int unsigned PREFIX_ADD_W = 16;

  typedef logic [PREFIX_ADD_W-1:0] prefix_add_t;

  function automatic prefix_add_t prefix_add(prefix_add_t a, prefix_add_t b);
    prefix_add_t carry_generate;
    prefix_add_t carry_propagate;
    prefix_add_t generate_next;
    prefix_add_t propagate_next;

    carry_generate  = a & b;
    carry_propagate = a ^ b;
    for (int span = 1; span < PREFIX_ADD_W; span = span * 2) begin
      generate_next  = carry_generate;
      propagate_next = carry_propagate;
      for (int i = span; i < PREFIX_ADD_W; i++) begin
        generate_next[i]  = carry_generate[i] | (carry_propagate[i] & carry_generate[i-span]);
        propagate_next[i] = carry_propagate[i] & carry_propagate[i-span];
      end
      carry_generate  = generate_next;
      carry_propagate = propagate_next;
    end
    return (a ^ b) ^ {carry_generate[PREFIX_ADD_W-2:0], 1'b0};
  endfunction

  // Words of a line that a legal INCR or WRAP burst reads, one bit per 8-byte word. Every beat
  // returns its whole word, so these are the bytes that the read returns.
  typedef logic [BEATS-1:0] line_words_t;

  function automatic line_words_t burst_words(logic [LINE_OFFSET_W-1:0] offset,
                                              logic [LINE_OFFSET_W-1:0] len, logic [1:0] size,
                                              logic [1:0] burst);
    logic [LINE_OFFSET_W-1:0] size_mask;
    logic [LINE_OFFSET_W-1:0] wrap_mask;
    logic [LINE_OFFSET_W-1:0] incr_last;
    logic [BEAT_W-1:0] first;
    logic [BEAT_W-1:0] last;
    line_words_t words;

    size_mask = LINE_OFFSET_W'((1 << size) - 1);
    wrap_mask = (len << size) | size_mask;
    incr_last = ((offset & ~size_mask) + (len << size)) | size_mask;
    if (burst == 2'b10) begin
      first = BEAT_W'((offset & ~wrap_mask) >> BEAT_W);
      last  = BEAT_W'((offset | wrap_mask) >> BEAT_W);
    end else begin
      first = BEAT_W'(offset >> BEAT_W);
      last  = BEAT_W'(incr_last >> BEAT_W);
    end
    for (int w = 0; w < BEATS; w++) begin
      words[w] = (BEAT_W'(w) >= first) && (BEAT_W'(w) <= last);
    end
    return words;
  endfunction

  // LA + START within the line's bank, where start is the START of the line's bank. With two banks
  // START is below 16,384, and the carry out of the bank's lines must not reach the bank bit.
  function automatic la_t la_plus_start(la_t la, la_t start, int unsigned banks);
    la_t sum;
    sum = la_t'(prefix_add(prefix_add_t'(la), prefix_add_t'(start)));
    if (banks > 1) begin
      sum[BANK_LA_BIT] = la[BANK_LA_BIT];
    end
    return sum;
  endfunction

  // Map sizes of one bank
  function automatic int unsigned bank_lines(int unsigned banks);
    return LINES / banks;
  endfunction

  function automatic int unsigned bank_spares(int unsigned banks);
    return SPARES / banks;
  endfunction

  function automatic int unsigned bank_regions(int unsigned banks);
    return REGIONS / banks;
  endfunction

  // Region of slot within bank: 16 bank + slot[13:10] with two banks, the gap slot 16,384 in the
  // bank's last region
  function automatic region_t bank_slot_region(bank_t bank, slot_t slot, int unsigned banks);
    if (banks > 1) begin
      return (slot[SLOT_W-2]) ? region_t'({bank, 4'hf}) : region_t'({bank, slot[REGION_SHIFT+:REGION_W-1]});
    end
    return slot_region(slot);
  endfunction

  function automatic ref_set_t ladder_refs(ref_set_t base, ref_offset_t offset);
    return
    '{
        r2: ladder_code(base.r2, offset.d2),
        r1: ladder_code(base.r1, offset.d1),
        r0: ladder_code(base.r0, offset.d0)
    }
    ;
  endfunction

endpackage
