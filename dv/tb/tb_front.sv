// Unit testbench of the host front end with behavioural arbiter, sequencer and decoder
`ifndef LZF_BANKS
`define LZF_BANKS 1
`endif
module tb_front #(
    parameter int BANKS = `LZF_BANKS
);
  import lzf_pkg::*;

  localparam int T_SENSE = 8;
  localparam int SMALL_SENSE[2] = '{2, 5};
  localparam int LADDER = 2;
  localparam int RUN_LIMIT = 8;
  localparam int MAX_CYCLES = 400000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int INCR = 1;
  localparam int WRAP = 2;

  // Clock, reset, configuration
  logic clk = 1'b0;
  logic rst_n;
  cfg_t cfg;
  longint cycle = 0;
  int errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // AXI
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  // Between the units and the stand-ins
  rd_sense_req_t rd_arb_sense;
  logic [BANKS-1:0] arb_rd_sense_ok;
  logic [BANKS-1:0] arb_rd_park_ok;
  rd_sense_req_t [BANKS-1:0] rd_arb_retry;
  logic rd_arb_retry_older;
  logic [BANKS-1:0] arb_rd_retry_ack;
  rd_sense_req_t [BANKS-1:0] rd_arb_park;
  logic rd_arb_park_older;
  logic [BANKS-1:0] arb_rd_park_ack;
  line_event_t lb_rd_full;
  lb_line_t lb_rd_full_line;
  la_t rd_lb_acc_la;
  logic lb_rd_acc_hit;
  lb_line_t lb_rd_acc_line;
  la_t rd_lb_grant_la;
  logic lb_rd_grant_hit;
  lb_line_t lb_rd_grant_line;
  logic lb_rd_acc_prog;
  line_event_t lb_rd_prog_line;
  rd_event_t rd_tel_event;
  logic rd_idle;
  logic wr_lb_open_valid;
  la_t wr_lb_open_la;
  logic lb_wr_open_ready;
  lb_idx_t lb_wr_open_entry;
  logic wr_lb_beat_valid;
  lb_idx_t wr_lb_beat_entry;
  logic [BEAT_W-1:0] wr_lb_beat_index;
  logic [AXI_DATA_W-1:0] wr_lb_beat_data;
  logic [AXI_STRB_W-1:0] wr_lb_beat_strb;
  logic wr_lb_beat_last;
  logic wr_idle;
  lb_job_t lb_arb_job;
  logic lb_arb_full;
  logic arb_lb_start_valid;
  lb_idx_t arb_lb_start_entry;
  lb_idx_t pv_lb_rd_entry;
  lb_line_t lb_pv_line;
  lb_fill_t pv_lb_fill;
  job_done_t pv_job_done;
  logic lb_empty;
  dec_res_t dec_res;
  logic mp_rd_stall;
  rd_slot_t mp_rd_stall_slot;
  line_event_t pv_line_event;
  logic [LB_ENTRIES-1:0] lb_wr_held;
  logic [MAP_SEQ_W-1:0] map_seq = '0;
  bit hold_jobs = 1'b0;

  // Map changes of held jobs advance MAP_SEQ at the edge that ends their done cycle
  always @(posedge clk) begin
    if (rst_n && pv_job_done.valid && pv_job_done.map_hold) map_seq <= map_seq + 1'b1;
  end

  // Units under test
  lzf_axi_rd #(
      .BANKS(BANKS)
  ) u_axi_rd (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_i             (cfg),
      .s_axi_arid        (arid),
      .s_axi_araddr      (araddr),
      .s_axi_arlen       (arlen),
      .s_axi_arsize      (arsize),
      .s_axi_arburst     (arburst),
      .s_axi_arlock      (1'b0),
      .s_axi_arvalid     (arvalid),
      .s_axi_arready     (arready),
      .s_axi_rid         (rid),
      .s_axi_rdata       (rdata),
      .s_axi_rresp       (rresp),
      .s_axi_rlast       (rlast),
      .s_axi_rvalid      (rvalid),
      .s_axi_rready      (rready),
      .rd_arb_sense_o    (rd_arb_sense),
      .arb_rd_sense_ok_i (arb_rd_sense_ok),
      .arb_rd_park_ok_i  (arb_rd_park_ok),
      .rd_arb_retry_o    (rd_arb_retry),
      .rd_arb_retry_older_o(rd_arb_retry_older),
      .arb_rd_retry_ack_i(arb_rd_retry_ack),
      .rd_arb_park_o     (rd_arb_park),
      .rd_arb_park_older_o(rd_arb_park_older),
      .arb_rd_park_ack_i (arb_rd_park_ack),
      .arb_rd_hold_i     ('0),
      .rd_lb_acc_la_o    (rd_lb_acc_la),
      .lb_rd_acc_hit_i   (lb_rd_acc_hit),
      .lb_rd_acc_line_i  (lb_rd_acc_line),
      .rd_lb_grant_la_o  (rd_lb_grant_la),
      .lb_rd_grant_hit_i (lb_rd_grant_hit),
      .lb_rd_grant_line_i(lb_rd_grant_line),
      .lb_rd_acc_prog_i  (lb_rd_acc_prog),
      .lb_rd_prog_line_i (lb_rd_prog_line),
      .lb_rd_full_i      (lb_rd_full),
      .lb_rd_full_line_i (lb_rd_full_line),
      .dec_rd_res_i      (dec_res),
      .mp_rd_stall_i     (mp_rd_stall),
      .mp_rd_stall_slot_i(mp_rd_stall_slot),
      .pv_rd_line_event_i(pv_line_event),
      .rd_tel_event_o    (rd_tel_event),
      .rd_idle_o         (rd_idle),
      .pwr_rd_host_open_i(1'b1)
  );

  lzf_axi_wr u_axi_wr (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_i             (cfg),
      .s_axi_awid        (awid),
      .s_axi_awaddr      (awaddr),
      .s_axi_awlen       (awlen),
      .s_axi_awsize      (awsize),
      .s_axi_awburst     (awburst),
      .s_axi_awlock      (1'b0),
      .s_axi_awvalid     (awvalid),
      .s_axi_awready     (awready),
      .s_axi_wdata       (wdata),
      .s_axi_wstrb       (wstrb),
      .s_axi_wlast       (wlast),
      .s_axi_wvalid      (wvalid),
      .s_axi_wready      (wready),
      .s_axi_bid         (bid),
      .s_axi_bresp       (bresp),
      .s_axi_bvalid      (bvalid),
      .s_axi_bready      (bready),
      .wr_lb_open_valid_o(wr_lb_open_valid),
      .wr_lb_open_la_o   (wr_lb_open_la),
      .lb_wr_open_ready_i(lb_wr_open_ready),
      .lb_wr_open_entry_i(lb_wr_open_entry),
      .wr_lb_beat_valid_o(wr_lb_beat_valid),
      .wr_lb_beat_entry_o(wr_lb_beat_entry),
      .wr_lb_beat_index_o(wr_lb_beat_index),
      .wr_lb_beat_data_o (wr_lb_beat_data),
      .wr_lb_beat_strb_o (wr_lb_beat_strb),
      .wr_lb_beat_last_o (wr_lb_beat_last),
      .job_done_i        (pv_job_done),
      .lb_wr_held_i      (lb_wr_held),
      .wr_idle_o         (wr_idle),
      .pwr_wr_host_open_i(1'b1)
  );

  lzf_line_buf #(
      .BANKS(BANKS)
  ) u_line_buf (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_i               (cfg),
      .rd_lb_acc_la_i      (rd_lb_acc_la),
      .lb_rd_acc_hit_o     (lb_rd_acc_hit),
      .lb_rd_acc_line_o    (lb_rd_acc_line),
      .rd_lb_grant_la_i    (rd_lb_grant_la),
      .lb_rd_grant_hit_o   (lb_rd_grant_hit),
      .lb_rd_grant_line_o  (lb_rd_grant_line),
      .lb_rd_acc_prog_o    (lb_rd_acc_prog),
      .lb_rd_prog_line_o   (lb_rd_prog_line),
      .lb_rd_full_o        (lb_rd_full),
      .lb_rd_full_line_o   (lb_rd_full_line),
      .wr_lb_open_valid_i  (wr_lb_open_valid),
      .wr_lb_open_la_i     (wr_lb_open_la),
      .lb_wr_open_ready_o  (lb_wr_open_ready),
      .lb_wr_open_entry_o  (lb_wr_open_entry),
      .wr_lb_beat_valid_i  (wr_lb_beat_valid),
      .wr_lb_beat_entry_i  (wr_lb_beat_entry),
      .wr_lb_beat_index_i  (wr_lb_beat_index),
      .wr_lb_beat_data_i   (wr_lb_beat_data),
      .wr_lb_beat_strb_i   (wr_lb_beat_strb),
      .wr_lb_beat_last_i   (wr_lb_beat_last),
      .lb_arb_job_o        (lb_arb_job),
      .lb_arb_full_o       (lb_arb_full),
      .wl_lb_start_i       ('0),
      .lb_wl_job_sum_o     (),
      .arb_lb_start_valid_i(arb_lb_start_valid),
      .arb_lb_start_entry_i(arb_lb_start_entry),
      .pv_lb_rd_entry_i    (pv_lb_rd_entry),
      .lb_pv_line_o        (lb_pv_line),
      .pv_lb_fill_i        (pv_lb_fill),
      .job_done_i          (pv_job_done),
      .wl_lb_map_seq_i     (map_seq),
      .lb_wr_held_o        (lb_wr_held),
      .lb_empty_o          (lb_empty)
  );

  // Helpers
  task automatic fail(input string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
  endtask

  function automatic int unsigned xorshift(input int unsigned s);
    int unsigned x;
    x = s;
    x ^= x << 13;
    x ^= x >> 17;
    x ^= x << 5;
    return x;
  endfunction

  function automatic byte unsigned init_byte(input int key);
    return byte'((key * 37) ^ ((key >> 6) * 11) ^ 32'h5a);
  endfunction

  function automatic bit burst_legal(input int addr, input int len, input int size,
                                     input int burst);
    int nbytes;
    int offset;
    if (size > 3) return 1'b0;
    nbytes = 1 << size;
    offset = addr % 64;
    if (burst == INCR) return ((offset / nbytes) * nbytes + (len + 1) * nbytes) <= 64;
    if (burst == WRAP) begin
      return (len == 1 || len == 3 || len == 7 || len == 15) && (offset % nbytes == 0)
          && ((len + 1) * nbytes <= 64);
    end
    return 1'b0;
  endfunction

  // Byte address of beat n, from the AXI formulas
  function automatic int beat_addr(input int addr, input int len, input int size, input int burst,
                                   input int n);
    int nbytes;
    int aligned;
    int total;
    int lower;
    int a;
    nbytes  = 1 << size;
    aligned = (addr / nbytes) * nbytes;
    if (burst == INCR) return (n == 0) ? addr : aligned + n * nbytes;
    total = nbytes * (len + 1);
    lower = (addr / total) * total;
    a = addr + n * nbytes;
    if (a >= lower + total) a -= total;
    return a;
  endfunction

  function automatic logic [7:0] beat_lanes(input int a, input int size);
    logic [7:0] lanes;
    int nbytes;
    int low;
    int high;
    nbytes = 1 << size;
    low = a % 8;
    high = ((a / nbytes) * nbytes) % 8 + nbytes - 1;
    for (int b = 0; b < 8; b++) lanes[b] = (b >= low) && (b <= high);
    return lanes;
  endfunction

  // Versions of every byte the test touches, and the array as the stand-ins see it
  int ver_key[$];
  byte unsigned ver_val[$];
  longint ver_wtime[$];
  longint ver_btime[$];
  int ver_list[int][$];
  int write_vers[int][$];
  byte unsigned array_byte[int];
  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;

  function automatic void ver_init(input int key);
    if (!ver_list.exists(key)) begin
      ver_key.push_back(key);
      ver_val.push_back(init_byte(key));
      ver_wtime.push_back(-1);
      ver_btime.push_back(-1);
      ver_list[key].push_back(ver_key.size() - 1);
    end
  endfunction

  function automatic byte unsigned array_get(input int key);
    if (array_byte.exists(key)) return array_byte[key];
    return init_byte(key);
  endfunction

  // A byte read may show any version written before the beat, but nothing older
  // than the newest W beat taken before the AR was accepted.
  function automatic bit byte_ok(input int key, input byte unsigned value, input longint ta,
                                 input longint tr);
    int low;
    ver_init(key);
    low = 0;
    for (int i = 0; i < ver_list[key].size(); i++) begin
      if (ver_wtime[ver_list[key][i]] < ta) low = i;
    end
    for (int i = low; i < ver_list[key].size(); i++) begin
      if (ver_wtime[ver_list[key][i]] < tr && ver_val[ver_list[key][i]] == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Oldest value a read accepted at ta may return
  function automatic byte unsigned byte_floor(input int key, input longint ta);
    byte unsigned value;
    ver_init(key);
    value = 0;
    for (int i = 0; i < ver_list[key].size(); i++) begin
      if (ver_wtime[ver_list[key][i]] < ta) value = ver_val[ver_list[key][i]];
    end
    return value;
  endfunction

  // Newest acknowledged value of a byte
  function automatic byte unsigned byte_acked(input int key);
    byte unsigned value;
    ver_init(key);
    value = 0;
    for (int i = 0; i < ver_list[key].size(); i++) begin
      if (ver_btime[ver_list[key][i]] != NEVER) value = ver_val[ver_list[key][i]];
    end
    return value;
  endfunction

  // After a reset the array is the only truth: every byte gets its array value as
  // a new version, and writes cut short drop out of the window.
  function automatic void versions_from_array(input longint now);
    foreach (ver_list[key]) begin
      ver_key.push_back(key);
      ver_val.push_back(array_get(key));
      ver_wtime.push_back(now);
      ver_btime.push_back(now);
      ver_list[key].push_back(ver_key.size() - 1);
    end
  endfunction

  // Lines that decode uncorrectable below a given ladder step, and lines that need the solver
  int bad_steps[int];
  bit corrected_line[int];

  // Master
  typedef struct packed {
    int id;
    int addr;
    int len;
    int size;
    int burst;
    int gap;
    bit err;
    bit bad;
    longint ta;
    int serial;
  } rd_txn_t;

  typedef struct packed {
    int id;
    int addr;
    int len;
    int size;
    int burst;
    int gap;
    bit err;
    int serial;
  } wr_txn_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0] strb;
    logic [7:0] lanes;
    bit last;
    bit drop;
    int key_base;
    int serial;
    int gap;
    int hold;
  } w_beat_t;

  rd_txn_t ar_queue[$];
  wr_txn_t aw_queue[$];
  w_beat_t w_queue[$];
  rd_txn_t rd_out[16][$];
  wr_txn_t wr_out[16][$];
  bit hold_release[int];
  int rd_serial = 0;
  int wr_serial = 0;
  int rd_done = 0;
  int wr_done = 0;
  int rd_issued = 0;
  int wr_issued = 0;
  int rready_pct = 100;
  int bready_pct = 100;

  // With strict_reads set every byte read must be the newest taken before the AR
  bit strict_reads = 1'b0;
  longint wr_btime[int];
  longint rd_finish[int];
  longint rd_latency[int];
  longint rd_accept[int];
  longint rd_first[int];
  int r_beats = 0;
  longint r_first = -1;
  longint r_last_cycle = -1;
  int max_clean_latency = 0;
  int slverr_reads = 0;
  int slverr_writes = 0;
  int unsigned rng_master = 32'h1234_5678;

  function automatic int master_rand(input int n);
    rng_master = xorshift(rng_master);
    return int'(rng_master % n);
  endfunction

  function automatic void queue_read(input int id, input int addr, input int len, input int size,
                                     input int burst, input int gap);
    rd_txn_t t;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.gap = gap;
    t.err = !burst_legal(addr, len, size, burst) || !cfg.host_en;
    t.bad = bad_steps.exists(addr / 64) && (bad_steps[addr/64] > LADDER);
    t.ta = 0;
    t.serial = rd_serial++;
    rd_issued++;
    ar_queue.push_back(t);
  endfunction

  function automatic void queue_write(input int id, input int addr, input int len, input int size,
                                      input int burst, input int gap, input int wgap,
                                      input int hold, input bit random_strb);
    wr_txn_t t;
    w_beat_t beat;
    int a;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.gap = gap;
    t.err = !burst_legal(addr, len, size, burst) || !cfg.host_en;
    t.serial = wr_serial++;
    wr_issued++;
    aw_queue.push_back(t);
    for (int n = 0; n <= len; n++) begin
      for (int b = 0; b < 8; b++) beat.data[8*b+:8] = 8'(master_rand(256));
      beat.drop = t.err;
      if (!t.err) begin
        a = beat_addr(addr, len, size, burst, n);
        beat.lanes = beat_lanes(a, size);
        beat.key_base = (addr / 64) * 64 + ((a % 64) / 8) * 8;
      end else begin
        beat.lanes = '0;
        beat.key_base = 0;
      end
      beat.strb = random_strb ? 8'(master_rand(256)) : 8'hff;
      beat.last = (n == len);
      beat.serial = t.serial;
      beat.gap = (n == 0) ? wgap : ((master_rand(4) == 0) ? master_rand(3) : 0);
      beat.hold = hold;
      w_queue.push_back(beat);
    end
  endfunction

  // AR driver
  rd_txn_t ar_cur;
  always @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else begin
      if (arvalid && arready) begin
        ar_cur.ta = cycle;
        rd_accept[ar_cur.serial] = cycle;
        rd_out[ar_cur.id].push_back(ar_cur);
      end
      if (!arvalid || arready) begin
        if (ar_queue.size() > 0 && ar_queue[0].gap > 0) begin
          ar_queue[0].gap = ar_queue[0].gap - 1;
          arvalid <= 1'b0;
        end else if (ar_queue.size() > 0) begin
          ar_cur = ar_queue.pop_front();
          arid <= 4'(ar_cur.id);
          araddr <= 21'(ar_cur.addr);
          arlen <= 8'(ar_cur.len);
          arsize <= 3'(ar_cur.size);
          arburst <= 2'(ar_cur.burst);
          arvalid <= 1'b1;
        end else begin
          arvalid <= 1'b0;
        end
      end
    end
  end

  // AW driver
  wr_txn_t aw_cur;
  always @(posedge clk) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        wr_out[aw_cur.id].push_back(aw_cur);
      end
      if (!awvalid || awready) begin
        if (aw_queue.size() > 0 && aw_queue[0].gap > 0) begin
          aw_queue[0].gap = aw_queue[0].gap - 1;
          awvalid <= 1'b0;
        end else if (aw_queue.size() > 0) begin
          aw_cur = aw_queue.pop_front();
          awid <= 4'(aw_cur.id);
          awaddr <= 21'(aw_cur.addr);
          awlen <= 8'(aw_cur.len);
          awsize <= 3'(aw_cur.size);
          awburst <= 2'(aw_cur.burst);
          awvalid <= 1'b1;
        end else begin
          awvalid <= 1'b0;
        end
      end
    end
  end

  // W driver; beats may go out ahead of their AW
  w_beat_t w_cur;
  always @(posedge clk) begin
    if (!rst_n) begin
      wvalid <= 1'b0;
    end else begin
      if (wvalid && wready) begin
        if (!w_cur.drop) begin
          for (int b = 0; b < 8; b++) begin
            if (w_cur.lanes[b] && w_cur.strb[b]) begin
              ver_init(w_cur.key_base + b);
              ver_key.push_back(w_cur.key_base + b);
              ver_val.push_back(w_cur.data[8*b+:8]);
              ver_wtime.push_back(cycle);
              ver_btime.push_back(NEVER);
              ver_list[w_cur.key_base+b].push_back(ver_key.size() - 1);
              write_vers[w_cur.serial].push_back(ver_key.size() - 1);
            end
          end
        end
      end
      if (!wvalid || wready) begin
        if (w_queue.size() > 0 && w_queue[0].hold != 0 && !hold_release.exists(
                w_queue[0].hold
            )) begin
          wvalid <= 1'b0;
        end else if (w_queue.size() > 0 && w_queue[0].gap > 0) begin
          w_queue[0].gap = w_queue[0].gap - 1;
          wvalid <= 1'b0;
        end else if (w_queue.size() > 0) begin
          w_cur = w_queue.pop_front();
          wdata  <= w_cur.data;
          wstrb  <= w_cur.strb;
          wlast  <= w_cur.last;
          wvalid <= 1'b1;
        end else begin
          wvalid <= 1'b0;
        end
      end
    end
  end

  // R monitor
  int unsigned rng_ready = 32'h0bad_cafe;
  rd_txn_t r_txn;
  bit r_in_burst = 1'b0;
  int r_beat = 0;
  always @(posedge clk) begin
    rng_ready = xorshift(rng_ready);
    rready <= rst_n && ((rng_ready % 100) < rready_pct);
    rng_ready = xorshift(rng_ready);
    bready <= rst_n && ((rng_ready % 100) < bready_pct);
    if (!rst_n) begin
      r_in_burst = 1'b0;
    end else if (rvalid && rready) begin
      if (!r_in_burst) begin
        if (rd_out[rid].size() == 0) begin
          fail($sformatf("R burst for ID %0d with nothing outstanding", rid));
        end else begin
          r_txn = rd_out[rid].pop_front();
          r_beat = 0;
          r_in_burst = 1'b1;
          rd_latency[r_txn.serial] = cycle - r_txn.ta;
          rd_first[r_txn.serial] = cycle;
        end
      end else if (rid != 4'(r_txn.id)) begin
        fail("R bursts interleaved");
      end
      if (r_in_burst) begin
        r_beats++;
        if (r_first < 0) r_first = cycle;
        r_last_cycle = cycle;
        if (r_txn.err || r_txn.bad) begin
          if (rresp != SLVERR || rdata != '0) begin
            fail($sformatf(
                 "read %0d beat %0d: expected SLVERR with zero data, got %0d %h",
                 r_txn.serial,
                 r_beat,
                 rresp,
                 rdata
                 ));
          end
        end else if (rresp != OKAY) begin
          fail($sformatf("read %0d beat %0d: unexpected RRESP %0d", r_txn.serial, r_beat, rresp));
        end else begin
          int a;
          int base;
          a = beat_addr(r_txn.addr, r_txn.len, r_txn.size, r_txn.burst, r_beat);
          base = (r_txn.addr / 64) * 64 + ((a % 64) / 8) * 8;
          for (int b = 0; b < 8; b++) begin
            if (!byte_ok(base + b, rdata[8*b+:8], r_txn.ta, cycle)
                || (strict_reads && (rdata[8*b+:8] != byte_floor(base + b, r_txn.ta)))) begin
              fail($sformatf(
                   "read %0d beat %0d byte %0d (line %h offset %0d): got %h, floor %h",
                   r_txn.serial,
                   r_beat,
                   b,
                   base / 64,
                   base % 64 + b,
                   rdata[8*b+:8],
                   byte_floor(
                       base + b, r_txn.ta
                   )
                   ));
            end
          end
        end
        if (rlast != (r_beat == r_txn.len)) begin
          fail($sformatf(
               "read %0d: RLAST %0d on beat %0d of len %0d", r_txn.serial, rlast, r_beat, r_txn.len
               ));
        end
        if (rlast) begin
          r_in_burst = 1'b0;
          rd_done++;
          rd_finish[r_txn.serial] = cycle;
          if (r_txn.err || r_txn.bad) slverr_reads++;
        end
        r_beat++;
      end
    end
  end

  // B monitor
  wr_txn_t b_txn;
  logic [1:0] b_expect;
  bit fill_fail_write[int];
  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      if (wr_out[bid].size() == 0) begin
        fail($sformatf("B for ID %0d with nothing outstanding", bid));
      end else begin
        b_txn = wr_out[bid].pop_front();
        b_expect = (b_txn.err || fill_fail_write.exists(b_txn.serial)) ? SLVERR : OKAY;
        if (bresp != b_expect) begin
          fail($sformatf("write %0d: BRESP %0d, expected %0d", b_txn.serial, bresp, b_expect));
        end
        if (write_vers.exists(b_txn.serial)) begin
          // A failed write never reaches the array, so its bytes leave the window
          for (int i = 0; i < write_vers[b_txn.serial].size(); i++) begin
            if (bresp == OKAY) ver_btime[write_vers[b_txn.serial][i]] = cycle;
            else ver_wtime[write_vers[b_txn.serial][i]] = NEVER;
          end
        end
        if (bresp == SLVERR) slverr_writes++;
        wr_btime[b_txn.serial] = cycle;
        wr_done++;
      end
    end
  end

  // Stand-in arbiter: one sense every t_sense+1 cycles, jobs as in the plan's grant order
  typedef enum int {
    G_NONE,
    G_READ,
    G_JOB
  } grant_e;

  typedef struct packed {
    longint   due;
    dec_res_t res;
  } pending_res_t;

  grant_e grant_kind = G_NONE;
  int t_sense = T_SENSE;
  int grant_slot;
  int grant_step;
  int grant_la;
  int grant_entry;
  longint macro_free_at = 0;
  bit job_busy = 1'b0;
  int pass_count = 0;
  bit arb_hold = 1'b0;

  // With lend_reads set the running job lends the macro to reads in its program part
  bit lend_reads = 1'b0;
  int lent_reads = 0;

  // Reads taken at acceptance from a partial entry laid over a full one
  int overlay_hits = 0;

  always @(posedge clk) begin
    if (rst_n && arvalid && arready && lb_rd_acc_hit
        && ((u_line_buf.acc_hit & u_line_buf.line_top & ~u_line_buf.entry_full) != '0)) begin
      overlay_hits++;
    end
  end
  int sense_count[int];
  pending_res_t dec_queue[$];
  int unsigned rng_arb = 32'h5eed_0001;
  int senses = 0;
  int jobs = 0;
  int parked_grants = 0;

  // Macro stand-in holding a sense back with ready low: stall_pct percent of the
  // senses wait 1 to stall_max cycles, reported like the port does, a cycle late
  int stall_pct = 0;
  int stall_max = 0;
  int stalls = 0;
  longint stall_from = 0;
  longint stall_until = 0;
  int stall_slot = 0;

  assign mp_rd_stall = (cycle >= stall_from) && (cycle < stall_until);
  assign mp_rd_stall_slot = rd_slot_t'(stall_slot);

  // Lines whose rows, once programmed, decode wrongly but clean at any ladder step
  // above 0, and senses of them that still take long in the decoder
  bit miscorrect_line[int];
  bit line_written[int];
  int slow_decode[int];

  // Lines whose next sense decodes in a given cycle, late and through the solver
  longint decode_at[int];

  // Fill reads that take this many cycles more
  int fill_extra = 0;
  int miscorrections = 0;
  int restarted_retries = 0;

  logic macro_free;
  logic lend;
  logic job_ready;
  logic job_due;
  logic read_allowed;
  logic read_take;
  logic job_decide;
  logic seq_idle;

  assign macro_free = (cycle >= macro_free_at) && !job_busy && (grant_kind == G_NONE) && !arb_hold;
  assign job_ready = lb_arb_job.valid;
  assign job_due = job_ready && ((pass_count >= RUN_LIMIT) || lb_arb_full);
  assign lend = lend_reads && job_busy && (seq_state == S_PROG) && (cycle >= macro_free_at)
      && (grant_kind == G_NONE) && !arb_hold;
  assign read_allowed = (macro_free && !job_due) || lend;

  // With two banks the stream is free of the job, which holds only its own bank. Reads
  // of that bank park, and go at the job's pause points when lending is on. Retries
  // come first, then parked reads, then the AR, and the older bits pick the bank.
  logic [BANKS-1:0] bank_held;
  logic [BANKS-1:0] retry_go;
  logic [BANKS-1:0] park_go;

  function automatic logic [BANKS-1:0] pick_bank(input logic [BANKS-1:0] go, input logic older);
    if (BANKS > 1 && go == '1) return older ? BANKS'(2) : BANKS'(1);
    return go;
  endfunction

  if (BANKS == 1) begin : g_arb_one
    assign bank_held = '0;
    assign retry_go = '0;
    assign park_go = '0;
    assign arb_rd_retry_ack[0] = read_allowed && rd_arb_retry[0].valid;
    assign arb_rd_sense_ok[0] = read_allowed && !rd_arb_retry[0].valid;
    assign arb_rd_park_ok = '0;
    assign arb_rd_park_ack = '0;
    assign read_take = arb_rd_sense_ok[0] && rd_arb_sense.valid;
    assign job_decide = macro_free && job_ready && seq_idle
        && (job_due || (!rd_arb_retry[0].valid && !rd_arb_sense.valid));
  end else begin : g_arb_two
    logic stream_free;
    logic [BANKS-1:0] may_go;

    assign bank_held = job_busy ? (BANKS'(1) << la_bank(la_t'(seq_la), BANKS)) : '0;
    assign stream_free = (cycle >= macro_free_at) && (grant_kind == G_NONE) && !arb_hold;
    assign may_go = ~bank_held | {BANKS{lend}};
    for (genvar b = 0; b < BANKS; b++) begin : g_go
      assign retry_go[b] = stream_free && may_go[b] && rd_arb_retry[b].valid;
      assign park_go[b] = stream_free && may_go[b] && rd_arb_park[b].valid;
      assign arb_rd_sense_ok[b] = stream_free && may_go[b] && !(|retry_go) && !(|park_go);
    end
    assign arb_rd_retry_ack = pick_bank(retry_go, rd_arb_retry_older);
    assign arb_rd_park_ack = (|retry_go) ? '0 : pick_bank(park_go, rd_arb_park_older);
    assign arb_rd_park_ok = bank_held;
    assign read_take = arb_rd_sense_ok[la_bank(rd_arb_sense.la, BANKS)] && rd_arb_sense.valid;
    assign job_decide = !job_busy && (grant_kind == G_NONE) && !arb_hold && job_ready && seq_idle
        && !(|retry_go) && !(|park_go) && !read_take;
  end
  assign arb_lb_start_valid = (grant_kind == G_JOB) && lb_arb_job.valid
      && (lb_arb_job.entry == lb_idx_t'(grant_entry));
  assign arb_lb_start_entry = lb_idx_t'(grant_entry);

  function automatic line_t array_line(input int la);
    line_t line;
    for (int b = 0; b < 64; b++) line[8*b+:8] = array_get(la * 64 + b);
    return line;
  endfunction

  // Stand-in sequencer
  typedef enum int {
    S_IDLE,
    S_FILL,
    S_PROG,
    S_DONE
  } seq_e;

  seq_e seq_state = S_IDLE;
  longint seq_time;
  int seq_entry;
  int seq_la;
  int prog_delay_force = 0;
  int done_delay_force = 0;
  int unsigned rng_seq = 32'h7777_0003;
  int started_la[$];

  assign seq_idle = (seq_state == S_IDLE);
  assign pv_lb_rd_entry = lb_idx_t'(seq_entry);

  function automatic void push_result(input longint due, input dec_res_t res);
    pending_res_t p;
    p.due = due;
    p.res = res;
    dec_queue.push_back(p);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      grant_kind <= G_NONE;
      macro_free_at <= 0;
      job_busy <= 1'b0;
      pass_count <= 0;
      dec_queue.delete();
      dec_res <= '0;
      pv_lb_fill <= '0;
      pv_job_done <= '0;
      pv_line_event <= '0;
      seq_state <= S_IDLE;
      seq_entry <= 0;
    end else begin
      dec_res_t res;
      int pick;

      // Decision
      if ((|arb_rd_retry_ack) || (|arb_rd_park_ack) || read_take) begin
        rd_sense_req_t req;
        req = rd_arb_sense;
        for (int b = 0; b < BANKS; b++) begin
          if (arb_rd_park_ack[b]) begin
            req = rd_arb_park[b];
            parked_grants++;
          end
        end
        for (int b = 0; b < BANKS; b++) begin
          if (arb_rd_retry_ack[b]) req = rd_arb_retry[b];
        end
        grant_kind <= G_READ;
        if ((|arb_rd_retry_ack) && req.step == '0) restarted_retries++;
        grant_slot <= int'(req.slot);
        grant_step <= (|arb_rd_retry_ack) ? int'(req.step) : 0;
        grant_la   <= int'(req.la);
        macro_free_at <= cycle + t_sense + 1;
        if (lend && (BANKS == 1 || bank_held[la_bank(req.la, BANKS)])) lent_reads++;
        else if (BANKS == 1 && job_ready && pass_count < 255) pass_count <= pass_count + 1;
      end else if (job_decide) begin
        grant_kind <= G_JOB;
        grant_entry <= int'(lb_arb_job.entry);
        grant_la <= int'(lb_arb_job.la);
      end else begin
        grant_kind <= G_NONE;
      end

      // Grant of a read: the command goes out next cycle
      if (grant_kind == G_READ) begin
        int extra;
        int stall;
        stall = 0;
        rng_arb = xorshift(rng_arb);
        if (stall_pct != 0 && int'(rng_arb % 100) < stall_pct) begin
          rng_arb = xorshift(rng_arb);
          stall = 1 + int'(rng_arb % stall_max);
          stalls++;
          stall_from <= cycle + 2;
          stall_until <= cycle + 2 + stall;
          stall_slot <= grant_slot;
          macro_free_at <= macro_free_at + stall;
        end
        senses++;
        if (sense_count.exists(grant_la)) sense_count[grant_la]++;
        else sense_count[grant_la] = 1;
        res = '0;
        res.valid = 1'b1;
        res.tag.src = SRC_HOST;
        res.tag.slot = rd_slot_t'(grant_slot);
        res.tag.step = ladder_step_t'(grant_step);
        res.data = array_line(grant_la);
        extra = 0;
        if (job_busy && (grant_la == seq_la)) begin
          fail($sformatf("sense of line %h while its job runs", grant_la));
          res.odd_status = HALF_UNCORR;
          res.data = ~res.data;
        end
        if (bad_steps.exists(grant_la) && grant_step < bad_steps[grant_la]) begin
          res.odd_status = HALF_UNCORR;
          res.even_status = HALF_CORR;
          res.data = {8{64'hdead_beef_dead_beef}};
        end else if (corrected_line.exists(grant_la)) begin
          rng_arb = xorshift(rng_arb);
          extra = 10 + int'(rng_arb % 30);
          res.even_status = HALF_CORR;
          res.even_bits = 3'd2;
          res.solved = 1'b1;
        end
        if (miscorrect_line.exists(grant_la) && line_written.exists(grant_la) && grant_step > 0) begin
          res.odd_status = HALF_CLEAN;
          res.even_status = HALF_CLEAN;
          res.data = ~array_line(grant_la);
          miscorrections++;
        end
        if (slow_decode.exists(grant_la) && grant_step == 0) begin
          extra = slow_decode[grant_la];
          res.solved = 1'b1;
        end
        if (decode_at.exists(grant_la)) begin
          extra = int'(decode_at[grant_la] - (cycle + t_sense + 3 + stall));
          if (extra < 0) fail($sformatf("decode of line %h cannot come at cycle %0d", grant_la, decode_at[grant_la]));
          res.solved = 1'b1;
          decode_at.delete(grant_la);
        end
        push_result(cycle + t_sense + 3 + extra + stall, res);
      end

      // Job start
      if (arb_lb_start_valid) begin
        job_busy   <= 1'b1;
        pass_count <= 0;
        jobs++;
        seq_entry <= grant_entry;
        seq_la <= grant_la;
        started_la.push_back(grant_la);
        rng_seq = xorshift(rng_seq);
        if (lb_arb_job.partial) begin
          seq_state <= S_FILL;
          seq_time  <= cycle + t_sense + 4 + fill_extra;
          if (BANKS > 1 && macro_free_at < cycle + t_sense + 2) macro_free_at <= cycle + t_sense + 2;
          res = '0;
          res.valid = 1'b1;
          res.tag.src = SRC_JOB;
          res.data = array_line(grant_la);
          if (bad_steps.exists(grant_la)) res.odd_status = HALF_UNCORR;
          push_result(cycle + t_sense + 4 + fill_extra, res);
        end else begin
          seq_state <= S_PROG;
          seq_time <= cycle + ((prog_delay_force != 0) ? prog_delay_force : 20 + int'(rng_seq % 60));
        end
      end

      // Sequencer
      pv_lb_fill  <= '0;
      pv_job_done <= '0;
      pv_line_event <= '0;
      case (seq_state)
        S_FILL: begin
          if (cycle == seq_time && bad_steps.exists(seq_la)) begin
            // Uncorrectable fill: the job ends with SLVERR and the line is left alone
            job_busy <= 1'b0;
            pv_job_done.valid <= 1'b1;
            pv_job_done.entry <= lb_idx_t'(seq_entry);
            pv_job_done.slverr <= 1'b1;
            seq_state <= S_IDLE;
          end else if (cycle == seq_time) begin
            line_t merged;
            merged = array_line(seq_la);
            for (int b = 0; b < 64; b++) begin
              if (lb_pv_line.mask[b]) merged[8*b+:8] = lb_pv_line.data[8*b+:8];
            end
            pv_lb_fill.valid <= 1'b1;
            pv_lb_fill.entry <= lb_idx_t'(seq_entry);
            pv_lb_fill.data  <= merged;
            rng_seq = xorshift(rng_seq);
            seq_state <= S_PROG;
            seq_time <= cycle + 1 + ((prog_delay_force != 0) ? prog_delay_force : 20 + int'(rng_seq % 60));
          end
        end
        S_PROG: begin
          if (cycle == seq_time) begin
            if (lb_pv_line.mask != '1) fail("programmed entry is not full");
            for (int b = 0; b < 64; b++) array_byte[seq_la*64+b] = lb_pv_line.data[8*b+:8];
            line_written[seq_la] = 1'b1;
            if (miscorrect_line.exists(seq_la)) bad_steps.delete(seq_la);
            job_busy <= 1'b0;
            pv_line_event.valid <= 1'b1;
            pv_line_event.la <= la_t'(seq_la);
            rng_seq = xorshift(rng_seq);
            if (done_delay_force != 0) begin
              seq_state <= S_DONE;
              seq_time  <= cycle + done_delay_force;
            end else if (rng_seq % 3 == 0) begin
              seq_state <= S_DONE;
              seq_time  <= cycle + 1 + int'((rng_seq >> 4) % 4);
            end else begin
              pv_job_done.valid <= 1'b1;
              pv_job_done.entry <= lb_idx_t'(seq_entry);
              pv_job_done.map_hold <= hold_jobs;
              seq_state <= S_IDLE;
            end
          end
        end
        S_DONE: begin
          if (cycle == seq_time) begin
            pv_job_done.valid <= 1'b1;
            pv_job_done.entry <= lb_idx_t'(seq_entry);
            pv_job_done.map_hold <= hold_jobs;
            seq_state <= S_IDLE;
          end
        end
        default: ;
      endcase

      // Decoder output, one line a cycle
      pick = -1;
      for (int i = 0; i < dec_queue.size(); i++) begin
        if (dec_queue[i].due <= cycle + 1 && (pick < 0 || dec_queue[i].due < dec_queue[pick].due)) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        dec_res <= dec_queue[pick].res;
        dec_queue.delete(pick);
      end else begin
        dec_res <= '0;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle > MAX_CYCLES) begin
      $display("FAIL tb_front: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Test sequence
  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_all(input string what, input int limit);
    longint start;
    start = cycle;
    while (rd_done < rd_issued || wr_done < wr_issued) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: %0d of %0d reads and %0d of %0d writes done after %0d cycles",
             what,
             rd_done,
             rd_issued,
             wr_done,
             wr_issued,
             limit
             ));
        return;
      end
    end
    @(negedge clk);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    wait_cycles(4);
    if (arready || awready || wready || rvalid || bvalid || lb_wr_open_ready) begin
      fail("ready or valid high in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  int seed = 1;
  int line_set[8] = '{
      15'h0010,
      15'h0011,
      15'h0400,
      15'h7fff,
      15'h1234,
      15'h0001,
      15'h2222,
      15'h0abc
  };

  // Three entries of one line: a finished job's entry held for MAP_ACK, a second
  // job of the line in program above it and a partial write on top. A read of the
  // line is taken at acceptance from the view, without a sense.
  // A whole-line job of line la left waiting for its done pulse keeps the sequencer busy, so an
  // entry written next is not programmed meanwhile
  task automatic hold_sequencer(input int la);
    prog_delay_force = 20;
    done_delay_force = 300;
    queue_write(3, la * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
    while (!(arb_lb_start_valid && grant_la == la)) @(posedge clk);
    @(posedge clk);
    while (job_busy) @(posedge clk);
    @(negedge clk);
    prog_delay_force = 0;
    done_delay_force = 0;
  endtask

  task automatic own_line_over_held();
    int la;
    int r0;
    int senses_before;
    logic [MAP_SEQ_W-1:0] seq0;
    la = 15'h0d00;
    wait_all("before own line over held", 2000);
    @(negedge clk);
    cfg.map_sync = 1'b1;
    cfg.map_ack = map_seq;
    hold_jobs = 1'b1;
    seq0 = map_seq;
    queue_write(3, la * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
    while (map_seq == seq0) @(posedge clk);
    @(negedge clk);
    hold_jobs = 1'b0;
    prog_delay_force = 300;
    queue_write(4, la * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
    while (!(job_busy && seq_state == S_PROG && seq_la == la)) @(posedge clk);
    @(negedge clk);
    queue_write(5, la * 64 + 16, 1, 3, INCR, 0, 0, 0, 1'b1);
    wait_cycles(20);
    if ($countones(u_line_buf.valid) != 3 || $countones(lb_wr_held) != 1) begin
      fail($sformatf("own line over held: %0d entries, %0d held, expected 3 and 1",
                     $countones(u_line_buf.valid), $countones(lb_wr_held)));
    end
    senses_before = sense_count.exists(la) ? sense_count[la] : 0;
    r0 = rd_done;
    @(negedge clk);
    queue_read(6, la * 64, 7, 3, INCR, 0);
    queue_read(7, la * 64 + 8, 3, 2, INCR, 0);
    while (rd_done < r0 + 2) @(posedge clk);
    if ((sense_count.exists(la) ? sense_count[la] : 0) != senses_before) begin
      fail("own line over held: read of the line sensed the macro");
    end
    @(negedge clk);
    cfg.map_ack = seq0 + 1'b1;
    wait_all("own line over held", 3000);
    prog_delay_force = 0;
    cfg.map_sync = 1'b0;
    for (int b = 0; b < 64; b++) begin
      if (array_get(la * 64 + b) != byte_acked(la * 64 + b)) begin
        fail("own line over held: programmed line differs from the writes");
      end
    end
    $display("own line over held: read served from three entries of the line");
  endtask


  // Two banks: reads of the bank a job holds park in their slots, at most PARK_LIMIT
  // of them, while reads of the other bank go on. The next AR of the held bank then
  // waits at the handshake and holds the ARs behind it until the job completes.
  int max_parked = 0;
  int full_done = 0;
  int deferred_cycles = 0;
  int both_parked_offers = 0;

  always @(posedge clk) begin
    if (rst_n && $countones(u_axi_rd.slot_parked) > max_parked) begin
      max_parked = $countones(u_axi_rd.slot_parked);
    end
    if (rst_n) full_done += $countones(u_axi_rd.full_done);
    if (rst_n && u_axi_rd.deferred_beats != '0) deferred_cycles++;
    if (rst_n && (&park_go)) both_parked_offers++;
  end

  task automatic park_limit();
    int job_la;
    int r0;
    int s0;
    longint job_end;
    int first_free[$];
    wait_all("before park limit", 3000);
    @(negedge clk);
    lend_reads = 1'b0;
    prog_delay_force = 400;
    job_la = 15'h4100;
    queue_write(1, job_la * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
    while (!(job_busy && seq_state == S_PROG && seq_la == job_la)) @(posedge clk);
    @(negedge clk);
    max_parked = 0;
    r0 = rd_done;

    // Two of the held bank, three of the free bank behind them
    queue_read(2, 15'h4201 * 64, 7, 3, INCR, 0);
    queue_read(3, 15'h4202 * 64, 7, 3, INCR, 0);
    for (int i = 0; i < 3; i++) begin
      first_free.push_back(rd_serial);
      queue_read(4 + i, (15'h0201 + i) * 64, 7, 3, INCR, 0);
    end
    while (rd_done < r0 + 3) begin
      @(posedge clk);
      if (!job_busy) begin
        fail("park limit: free-bank reads waited for the job of the other bank");
        break;
      end
    end

    // Three more of the held bank: two park, the third waits at the handshake with a
    // free-bank read behind it
    queue_read(7, 15'h4203 * 64, 7, 3, INCR, 0);
    queue_read(8, 15'h4204 * 64, 7, 3, INCR, 0);
    queue_read(9, 15'h4205 * 64, 7, 3, INCR, 0);
    s0 = rd_serial;
    queue_read(10, 15'h0210 * 64, 7, 3, INCR, 0);
    while (job_busy) @(posedge clk);
    job_end = cycle;
    if (max_parked != PARK_LIMIT) begin
      fail($sformatf("park limit: %0d reads parked at most, expected %0d", max_parked, PARK_LIMIT));
    end
    wait_all("park limit", 3000);
    if (rd_finish[s0] < job_end) fail("park limit: free-bank read passed a waiting AR");
    prog_delay_force = 0;
    $display("park limit: %0d reads parked at most, free-bank reads went on beside the job",
             max_parked);
  endtask

  // A read of the program's line that arrives during the fill read is parked and
  // completes from the job's entry, with a younger write laid over it, once the fill
  // has merged and before the job completes. The line is never sensed meanwhile.
  task automatic park_full_line(input bit younger);
    int la;
    int s0;
    int senses_before;
    int full0;
    longint job_end;
    wait_all("before parked read of the program's line", 3000);
    @(negedge clk);
    prog_delay_force = 200;
    la = 15'h4300 + younger;
    senses_before = sense_count.exists(la) ? sense_count[la] : 0;
    full0 = full_done;
    queue_write(1, la * 64 + 8, 0, 2, INCR, 0, 0, 0, 1'b0);
    while (!(job_busy && seq_state == S_FILL && seq_la == la)) @(posedge clk);
    @(negedge clk);
    if (younger) queue_write(2, la * 64 + 16, 0, 3, INCR, 0, 0, 0, 1'b0);
    s0 = rd_serial;
    queue_read(3, la * 64, 7, 3, INCR, younger ? 3 : 0);
    queue_read(4, 15'h0220 * 64, 7, 3, INCR, 0);
    while (job_busy) @(posedge clk);
    job_end = cycle;
    wait_all("parked read of the program's line", 3000);
    if (!rd_finish.exists(s0) || rd_finish[s0] >= job_end) begin
      fail("parked read of the program's line waited for the job");
    end
    if ((sense_count.exists(la) ? sense_count[la] : 0) != senses_before) begin
      fail("parked read of the program's line sensed the macro");
    end
    if (full_done != full0 + 1) begin
      fail($sformatf("%0d reads completed from the job's entry, expected 1", full_done - full0));
    end
    prog_delay_force = 0;
    $display("parked read of the program's line: completed %0d cycles before the job%s",
             job_end - rd_finish[s0], younger ? ", younger write over it" : "");
  endtask

  // Free-bank reads behind a parked read of their ID wait for it on R, and their beats
  // (16, more than an R window) must not close R to the reads of other IDs that
  // follow, nor to the parked read itself.
  task automatic park_same_id();
    int job_la;
    int s_park;
    int s_behind;
    int s_other[$];
    longint job_end;
    wait_all("before same ID behind a parked read", 3000);
    @(negedge clk);
    lend_reads = 1'b0;
    prog_delay_force = 400;
    job_la = 15'h4500;
    queue_write(1, job_la * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
    while (!(job_busy && seq_state == S_PROG && seq_la == job_la)) @(posedge clk);
    @(negedge clk);
    s_park = rd_serial;
    queue_read(5, 15'h4501 * 64, 7, 3, INCR, 0);
    s_behind = rd_serial;
    queue_read(5, 15'h0501 * 64, 7, 3, INCR, 0);
    queue_read(5, 15'h0509 * 64, 7, 3, INCR, 0);
    for (int i = 0; i < 4; i++) begin
      s_other.push_back(rd_serial);
      queue_read(6 + i, (15'h0502 + i) * 64, 7, 3, INCR, 0);
    end
    while (job_busy) @(posedge clk);
    job_end = cycle;
    wait_all("same ID behind a parked read", 3000);
    foreach (s_other[i]) begin
      if (rd_finish[s_other[i]] >= job_end) begin
        fail("same ID behind a parked read: reads of other IDs waited for the job");
      end
    end
    if (rd_finish[s_behind] <= rd_finish[s_park]) begin
      fail("same ID behind a parked read: R passed the parked read of its ID");
    end
    prog_delay_force = 0;
    $display("same ID behind a parked read: other IDs went on, R kept the ID's order");
  endtask

  // Parked reads of the program's line complete in the first cycle in which the job's entry
  // is full (cycle F), as line buffer hits taken in that cycle: every such slot is done in
  // cycle F+1, whatever holds the store port in cycle F.
  longint full_cycle = -1;
  logic [RD_SLOTS-1:0] full_want = '0;
  int full_checked = 0;
  int full_port_taken = 0;

  always @(posedge clk) begin
    if (BANKS > 1 && rst_n) begin
      if (full_cycle >= 0 && cycle == full_cycle + 1) begin
        for (int i = 0; i < RD_SLOTS; i++) begin
          if (full_want[i] && !u_axi_rd.slot_done[i]) begin
            fail($sformatf("parked read in slot %0d not done in the cycle after the entry filled", i));
          end
        end
      end
      if (lb_rd_full.valid) begin
        full_cycle = cycle;
        for (int i = 0; i < RD_SLOTS; i++) begin
          full_want[i] = u_axi_rd.slot_parked[i] && (u_axi_rd.slot_la[i] == lb_rd_full.la);
        end
        full_checked += $countones(full_want);
        if ((full_want != '0) && (u_axi_rd.dec_good || u_axi_rd.stage_q.valid)) full_port_taken++;
      end
    end
  end

  // Two loads of the line X under program park during its fill read, with two loads of other
  // lines of the bank, and a fifth load of the bank waits at the handshake. A read of the free
  // bank decodes in cycle F + decode_offset (none when decode_offset is below -20). Both loads
  // of X are done in F+1, the whole-line load sends its first beat in F+2 when R is free, and
  // the fifth load parks in F+1.
  task automatic park_full_timing(input int decode_offset, input int round);
    int la;
    int free_la;
    int s_whole;
    int s_fifth;
    int checked0;
    longint full_at;
    wait_all("before parked completion timing", 3000);
    @(negedge clk);
    lend_reads = 1'b0;
    prog_delay_force = 200;
    fill_extra = 24;
    la = 15'h4600 + 2 * round;
    free_la = 15'h0600 + round;
    checked0 = full_checked;
    queue_write(1, la * 64 + 4, 0, 2, INCR, 0, 0, 0, 1'b0);
    while (!(job_busy && seq_state == S_FILL && seq_la == la)) @(posedge clk);
    @(negedge clk);

    // The entry fills two cycles after the fill's result is due
    full_at = seq_time + 2;
    if (decode_offset >= -20) decode_at[free_la] = full_at + decode_offset;
    queue_read(7, free_la * 64, 7, 3, INCR, 0);
    s_whole = rd_serial;
    queue_read(2, la * 64, 7, 3, INCR, 0);
    queue_read(3, la * 64 + 16, 0, 3, INCR, 0);
    queue_read(4, (la + 1) * 64, 7, 3, INCR, 0);
    queue_read(5, (15'h4700 + round) * 64, 7, 3, INCR, 0);
    s_fifth = rd_serial;
    queue_read(6, (15'h4780 + round) * 64, 7, 3, INCR, 0);
    while (job_busy) @(posedge clk);
    wait_all("parked completion timing", 3000);
    fill_extra = 0;
    prog_delay_force = 0;
    decode_at.delete();

    if (full_cycle != full_at) begin
      fail($sformatf("parked completion timing: entry full at %0d, expected %0d", full_cycle, full_at));
    end
    if (full_checked != checked0 + 2) begin
      fail($sformatf("parked completion timing: %0d loads of the line parked at the fill, expected 2",
                     full_checked - checked0));
    end
    if (rd_accept[s_fifth] != full_cycle + 1) begin
      fail($sformatf("parked completion timing: fifth load accepted at %0d, expected %0d",
                     rd_accept[s_fifth], full_cycle + 1));
    end
    if (decode_offset < -20 && rd_first[s_whole] != full_cycle + 2) begin
      fail($sformatf("parked completion timing: first beat at %0d, expected %0d as a hit taken at %0d",
                     rd_first[s_whole], full_cycle + 2, full_cycle));
    end
    $display("parked completion timing: entry full at %0d, free-bank decode at %0s, first beat %0d, fifth load parked at %0d",
             full_cycle, (decode_offset < -20) ? "none" : $sformatf("F%s%0d", (decode_offset < 0) ? "-" : "+",
             (decode_offset < 0) ? -decode_offset : decode_offset),
             rd_first[s_whole], rd_accept[s_fifth]);
  endtask

  // Two banks: the directed cases at tSENSE 8 and at a small tSENSE, where R paces the
  // stream, then random traffic over lines of both banks
  task automatic dual_bank_tests();
    for (int pass = 0; pass < 2; pass++) begin
      wait_all("before two banks", 3000);
      @(negedge clk);
      t_sense = (pass == 0) ? T_SENSE : SMALL_SENSE[0];
      cfg.timing.t_sense = 4'(t_sense);
      $display("two banks at tSENSE %0d", t_sense);
      park_limit();
      park_same_id();
      park_full_line(1'b0);
      park_full_line(1'b1);
      park_full_timing(-100, 0);
      for (int offset = -1; offset <= 1; offset++) park_full_timing(offset, 2 + offset);
    end
    if (full_port_taken == 0) fail("two banks: no entry filled while a decoded line took the store port");
    wait_all("after two banks", 3000);
    @(negedge clk);
    t_sense = T_SENSE;
    cfg.timing.t_sense = 4'(t_sense);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      rng_master = 32'h1234_5678 ^ (seed * 32'h9e37_79b9);
      rng_arb = 32'h5eed_0001 ^ seed;
      rng_seq = 32'h7777_0003 ^ (seed << 3);
      rng_ready = 32'h0bad_cafe ^ (seed << 7);
    end
    rst_n = 1'b0;
    $display("tb_front: seed %0d", seed);
    cfg = '0;
    cfg.ladder_steps = LADDER;
    cfg.timing.t_sense = 4'(t_sense);
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bad_steps[15'h3000] = 1;
    bad_steps[15'h3001] = 2;
    bad_steps[15'h3002] = 3;
    corrected_line[15'h0400] = 1'b1;
    corrected_line[15'h3001] = 1'b1;

    // Host access off: first-cycle accesses after reset get SLVERR
    do_reset();
    queue_read(1, 15'h0100 * 64, 7, 3, INCR, 0);
    queue_write(2, 15'h0100 * 64, 3, 3, INCR, 0, 0, 0, 1'b0);
    wait_all("host off", 200);
    if (!lb_empty) fail("host-off write left a line buffer entry");
    if (senses != 0) fail("host-off read reached the macro");
    $display("host off: %0d SLVERR reads, %0d SLVERR writes", slverr_reads, slverr_writes);
    cfg.host_en = 1'b1;

    // Latency of one clean read
    begin
      int s;
      s = rd_serial;
      queue_read(3, 15'h0120 * 64, 7, 3, INCR, 0);
      wait_all("latency", 200);
      $display("clean read first beat %0d cycles after AR (target %0d)", rd_latency[s],
               T_SENSE + 5);
      if (rd_latency[s] != T_SENSE + 5) fail("clean read first beat not at tSENSE+5");
    end

    if (BANKS > 1) begin
      dual_bank_tests();
      line_set = '{15'h0010, 15'h4011, 15'h0400, 15'h7fff, 15'h1234, 15'h4001, 15'h2222, 15'h4abc};
    end else begin

    // Saturating streams of clean 64-byte reads. At tSENSE 8 the macro paces them
    // (8 beats in 9 cycles); at small tSENSE the R channel does, and every read
    // still sees its first beat exactly tSENSE+5 cycles after the AR.
    for (int pass = 0; pass < 3; pass++) begin
      int  s0;
      int  beats0;
      int  worst;
      int  best;
      real util;
      real util_min;
      t_sense = (pass == 0) ? T_SENSE : SMALL_SENSE[pass-1];
      cfg.timing.t_sense = 4'(t_sense);
      util_min = (t_sense + 1 >= 8) ? 8.0 / real'(t_sense + 1) - 0.005 : 0.995;
      s0 = rd_serial;
      beats0 = r_beats;
      r_first = -1;
      for (int i = 0; i < 48; i++) queue_read(master_rand(16), (15'h0200 + i) * 64, 7, 3, INCR, 0);
      wait_all("stream", 2000);
      util  = real'(r_beats - beats0) / real'(r_last_cycle - r_first + 1);
      worst = 0;
      best  = 1 << 30;
      for (int i = s0; i < rd_serial; i++) begin
        if (rd_latency[i] > worst) worst = int'(rd_latency[i]);
        if (rd_latency[i] < best) best = int'(rd_latency[i]);
      end
      $display(
          "stream tSENSE %0d: %0d beats in %0d cycles, R utilization %.3f, first-beat latency %0d to %0d",
          t_sense, r_beats - beats0, r_last_cycle - r_first + 1, util, best, worst);
      if (util < util_min) fail($sformatf("R utilization under %.3f", util_min));
      if (worst != t_sense + 5 || best != t_sense + 5) fail("stream first beat not at tSENSE+5");
    end
    t_sense = T_SENSE;
    cfg.timing.t_sense = 4'(t_sense);

    // A stream of corrected reads keeps the macro's pace. Each line misses its
    // booked window and comes back later, and it must cost R room only once.
    begin
      int  beats0;
      real util;
      for (int i = 0; i < 48; i++) corrected_line[15'h0280+i] = 1'b1;
      beats0  = r_beats;
      r_first = -1;
      for (int i = 0; i < 48; i++) queue_read(master_rand(16), (15'h0280 + i) * 64, 7, 3, INCR, 0);
      wait_all("corrected stream", 2000);
      util = real'(r_beats - beats0) / real'(r_last_cycle - r_first + 1);
      $display("corrected stream: %0d beats in %0d cycles, R utilization %.3f", r_beats - beats0,
               r_last_cycle - r_first + 1, util);
      if (util < 0.65) fail("corrected stream paced as if each line were charged twice");
    end

    // The macro holds some senses back with ready low. Every read still returns its
    // data with no beat lost or early, and the checker times the reads it did not hold.
    for (int pass = 0; pass < 2; pass++) begin
      int first0;
      int stalls0;
      t_sense = (pass == 0) ? T_SENSE : SMALL_SENSE[0];
      cfg.timing.t_sense = 4'(t_sense);
      stall_pct = 30;
      stall_max = 20;
      first0 = int'(lzf_front_chk_pkg::first_beats);
      stalls0 = stalls;
      for (int i = 0; i < 64; i++) begin
        queue_read(master_rand(16), (15'h0300 + master_rand(32)) * 64, 7, 3, INCR, 0);
        if (i % 8 == 7) queue_read(master_rand(16), 15'h0300 * 64 + 8, 0, 3, INCR, 0);
      end
      wait_all("stalled stream", 6000);
      $display("stalled stream tSENSE %0d: %0d senses held, %0d clean first beats timed", t_sense,
               stalls - stalls0, int'(lzf_front_chk_pkg::first_beats) - first0);
      if (stalls == stalls0) fail("stalled stream: no sense was held");
      if (int'(lzf_front_chk_pkg::first_beats) == first0) fail("stalled stream: no read timed");
      stall_pct = 0;
    end
    t_sense = T_SENSE;
    cfg.timing.t_sense = 4'(t_sense);

    // R1: second write to the line has its W delayed
    begin
      int s;
      s = wr_serial;
      queue_write(0, 15'h0500 * 64, 3, 3, INCR, 0, 0, 0, 1'b0);
      queue_write(1, 15'h0500 * 64 + 32, 3, 3, INCR, 0, 0, 1, 1'b0);
      wait_cycles(60);
      if (wr_done != wr_issued - 2) fail("R1: a write completed before the delayed W data");
      hold_release[1] = 1'b1;
      wait_all("R1 delayed W", 2000);
      queue_read(5, 15'h0500 * 64, 7, 3, INCR, 0);
      wait_all("R1 read back", 500);
    end

    // R1: a run of 8-byte stores to one line
    for (int i = 0; i < 8; i++)
    queue_write(master_rand(16), 15'h0501 * 64 + 8 * i, 0, 3, INCR, 0, 0, 0, 1'b0);
    wait_all("R1 store run", 3000);
    queue_read(6, 15'h0501 * 64, 7, 3, INCR, 0);
    wait_all("R1 store run read back", 500);

    // R2: four writes whose W waits for the master's own reads
    begin
      int r0;
      longint t0;
      r0 = rd_done;
      for (int i = 0; i < 4; i++)
      queue_write(i, (15'h0600 + i) * 64 + 8, 0, 3, INCR, 0, 0, 10, 1'b0);
      wait_cycles(10);
      if (!lb_arb_full || lb_arb_job.valid) fail("R2: line buffer not full of unready entries");
      for (int i = 0; i < 4; i++) queue_read(8 + i, (15'h0610 + i) * 64, 7, 3, INCR, 0);
      t0 = cycle;
      while (rd_done < r0 + 4 && cycle - t0 < 2000) @(posedge clk);
      if (rd_done < r0 + 4) fail("R2: reads blocked behind a full line buffer");
      hold_release[10] = 1'b1;
      wait_all("R2", 3000);
    end

    // R3: a read to a line whose job is running is served from the entry
    begin
      int sr;
      int sw;
      int senses_before;
      prog_delay_force = 400;
      sw = wr_serial;
      queue_write(7, 15'h0700 * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
      while (!(arb_lb_start_valid && grant_la == 15'h0700)) @(posedge clk);
      wait_cycles(5);
      senses_before = sense_count.exists(15'h0700) ? sense_count[15'h0700] : 0;
      sr = rd_serial;
      @(negedge clk);
      queue_read(9, 15'h0700 * 64, 7, 3, INCR, 0);
      while (rd_done < rd_issued) @(posedge clk);
      if (wr_btime.exists(sw)) fail("R3: write acknowledged before the read finished");
      if ((sense_count.exists(15'h0700) ? sense_count[15'h0700] : 0) != senses_before) begin
        fail("R3: read of a programming line sensed the macro");
      end
      $display("R3: read served in %0d cycles while the job ran", rd_latency[sr]);
      wait_all("R3", 2000);
      prog_delay_force = 0;
      // The version check accepted old or new bytes above, so compare with the write here
      for (int b = 0; b < 64; b++) begin
        if (array_get(15'h0700 * 64 + b) != byte_acked(15'h0700 * 64 + b)) begin
          fail("R3: programmed line differs from the write");
        end
      end
    end

    // Reads of a line under program with a younger partial entry over the job's entry.
    // The job's entry is full from the start or after its fill, lending is off or on,
    // and the reads are a full line, a narrow INCR and a WRAP.
    strict_reads = 1'b1;
    for (int variant = 0; variant < 4; variant++) begin
      int la;
      int sw;
      int r0;
      int senses_before;
      la = 15'h0a00 + variant;
      lend_reads = variant[1];
      prog_delay_force = 300;
      sw = wr_serial;
      if (variant[0]) queue_write(3, la * 64 + 24, 1, 3, INCR, 0, 0, 0, 1'b1);
      else queue_write(3, la * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
      while (!(job_busy && seq_state == S_PROG && seq_la == la)) @(posedge clk);
      @(negedge clk);
      queue_write(4, la * 64 + 20, 0, 2, INCR, 0, 0, 0, 1'b0);
      queue_write(5, la * 64 + 40, 2, 3, INCR, 0, 0, 0, 1'b1);
      wait_cycles(20);
      senses_before = sense_count.exists(la) ? sense_count[la] : 0;
      r0 = rd_done;
      @(negedge clk);
      queue_read(6, la * 64, 7, 3, INCR, 0);
      queue_read(7, la * 64 + 19, 7, 0, INCR, 0);
      queue_read(8, la * 64 + 40, 3, 3, WRAP, 0);
      queue_read(6, la * 64 + 6, 1, 1, WRAP, 0);
      while (rd_done < r0 + 4) @(posedge clk);
      if (wr_btime.exists(sw)) fail("own line: job's write acknowledged before the reads");
      if ((sense_count.exists(la) ? sense_count[la] : 0) != senses_before) begin
        fail($sformatf("own line variant %0d: reads of the line sensed the macro", variant));
      end
      wait_all("own line", 3000);
    end

    // The same read at every offset around the job's completion
    for (int offset = -4; offset < 5; offset++) begin
      int la;
      la = 15'h0a10 + offset + 4;
      lend_reads = 1'b1;
      prog_delay_force = 80;
      done_delay_force = 3;
      queue_write(3, la * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
      while (!(job_busy && seq_state == S_PROG && seq_la == la)) @(posedge clk);
      @(negedge clk);
      queue_write(4, la * 64 + 8, 0, 3, INCR, 0, 0, 0, 1'b1);
      while (cycle < seq_time + done_delay_force + offset - 1) @(posedge clk);
      @(negedge clk);
      queue_read(9, la * 64, 7, 3, INCR, 0);
      wait_all("own line at completion", 3000);
    end
    done_delay_force = 0;

    strict_reads = 1'b0;

    // A retry of a line whose job started after its first attempt waits for the job
    begin
      int la;
      int lent0;
      la = 15'h0a20;
      lend_reads = 1'b1;
      prog_delay_force = 300;
      bad_steps[la] = 1;
      slow_decode[la] = 60;
      lent0 = lent_reads;
      queue_read(10, la * 64, 7, 3, INCR, 0);
      while (rd_arb_sense.la != la_t'(la) || !read_take) @(posedge clk);
      @(negedge clk);
      queue_write(11, la * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
      queue_read(12, 15'h0a21 * 64, 7, 3, INCR, 80);
      wait_all("retry behind own-line job", 4000);
      if (lent_reads == lent0) fail("retry behind own-line job: no read lent by the job");
      bad_steps.delete(la);
      slow_decode.delete(la);
    end
    lend_reads = 1'b0;
    prog_delay_force = 0;
    strict_reads = 1'b0;
    $display("own line: %0d reads served from a partial entry over a full one", overlay_hits);
    if (overlay_hits < 16) fail("own line: too few reads served from a partial entry over a full one");

    // A read right behind a partial write sees its bytes through the grant copy
    for (int i = 0; i < 6; i++) begin
      queue_write(i, (15'h0800 + i) * 64 + 8 * i, 0, 3, INCR, 0, 0, 0, 1'b1);
      queue_read(i, (15'h0800 + i) * 64, 7, 3, INCR, 2 + i);
    end
    wait_all("partial write then read", 3000);

    // A merging AW at every distance from the entry becoming ready
    for (int gap = 0; gap < 10; gap++) begin
      queue_write(1, (15'h0900 + gap) * 64, 0, 3, INCR, 0, 0, 0, 1'b0);
      queue_write(2, (15'h0900 + gap) * 64 + 8, 0, 3, INCR, gap, 0, 0, 1'b0);
      wait_all("merge window", 2000);
      queue_read(3, (15'h0900 + gap) * 64, 1, 3, INCR, 0);
      wait_all("merge window read back", 500);
    end

    // Two entries for one line: the grant copy comes from the younger one while the
    // older job has left the macro but not yet completed
    begin
      prog_delay_force = 100;
      done_delay_force = 40;
      queue_write(4, 15'h0a00 * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
      while (!(arb_lb_start_valid && grant_la == 15'h0a00)) @(posedge clk);
      @(negedge clk);
      queue_write(5, 15'h0a00 * 64, 0, 3, INCR, 0, 0, 0, 1'b1);
      @(posedge clk);
      while (job_busy) @(posedge clk);
      @(negedge clk);
      if (seq_state != S_DONE) fail("older job completed before the read could be tried");
      queue_read(6, 15'h0a00 * 64, 7, 3, INCR, 0);
      prog_delay_force = 0;
      done_delay_force = 0;
      wait_all("two entries for one line", 3000);
    end

    // Fill read uncorrectable: every write merged into the entry gets SLVERR
    begin
      for (int i = 0; i < 3; i++) begin
        fill_fail_write[wr_serial] = 1'b1;
        queue_write(i, 15'h3001 * 64 + 8 * i, 0, 3, INCR, 0, 0, 0, 1'b1);
      end
      wait_all("fill failure", 2000);
      if (slverr_writes < 4) fail("fill failure: writes not answered with SLVERR");
    end

    // A retry whose grant copy covers the whole line completes from the copy even
    // though the line still decodes uncorrectable.
    begin
      hold_sequencer(15'h0b00);
      bad_steps[15'h3004] = 9;
      queue_write(3, 15'h3004 * 64, 7, 3, INCR, 0, 0, 20, 1'b0);
      queue_read(4, 15'h3004 * 64, 7, 3, INCR, 4);
      ar_queue[ar_queue.size()-1].bad = 1'b0;
      wait_cycles(8);
      hold_release[20] = 1'b1;
      wait_all("covering copy", 2000);
    end

    // A copy that holds only the word a read returns covers it too. The one-beat write needs a
    // fill read, which fails on the bad line, so the write itself gets SLVERR later.
    begin
      hold_sequencer(15'h0b01);
      bad_steps[15'h3005] = 9;
      fill_fail_write[wr_serial] = 1'b1;
      queue_write(3, 15'h3005 * 64 + 8, 0, 3, INCR, 0, 0, 21, 1'b0);
      queue_read(4, 15'h3005 * 64 + 8, 0, 3, INCR, 4);
      ar_queue[ar_queue.size()-1].bad = 1'b0;
      wait_cycles(8);
      hold_release[21] = 1'b1;
      wait_all("copy of the read's word", 2000);
    end

    // Retry ladder: lines bad below step 1 and 2 recover, step 3 fails with SLVERR
    queue_read(1, 15'h3000 * 64, 7, 3, INCR, 0);
    queue_read(1, 15'h3001 * 64 + 8, 3, 2, WRAP, 0);
    queue_read(2, 15'h3002 * 64, 0, 3, INCR, 0);
    queue_read(1, 15'h0120 * 64, 7, 3, INCR, 0);
    wait_all("ladder", 2000);

    // A program of the line completes between two attempts of a read, or while its
    // uncorrectable sense is still in the decoder. The next attempt must start again
    // at step 0, because a higher step miscorrects the new row in the stand-in.
    for (int variant = 0; variant < 2; variant++) begin
      int restarts0;
      restarts0 = restarted_retries;
      for (int delay = 0; delay < 14; delay++) begin
        int la;
        la = 15'h3100 + 16 * variant + delay;
        bad_steps[la] = LADDER;
        miscorrect_line[la] = 1'b1;
        if (variant == 1) slow_decode[la] = 90;
        prog_delay_force = 30;
        queue_read(master_rand(16), la * 64, 7, 3, INCR, 0);
        queue_write(master_rand(16), la * 64, 7, 3, INCR, delay, 0, 0, 1'b0);
        wait_all("restart", 3000);
        prog_delay_force = 0;
        queue_read(master_rand(16), la * 64, 7, 3, INCR, 0);
        wait_all("restart read back", 500);
      end
      $display("ladder restart %s: %0d retries restarted at step 0",
               variant == 0 ? "between attempts" : "in the decoder", restarted_retries - restarts0);
      if (restarted_retries == restarts0) fail("ladder restart: no program fell between attempts");
    end
    if (miscorrections != 0) fail($sformatf("%0d senses at a ladder step over a new row", miscorrections));

    // Jobs that changed the map under MAP_SYNC hold their B responses until MAP_ACK
    // covers their change, across the wrap of MAP_SEQ. All four entries held leave
    // reads going, held lines still hit at acceptance, and a fifth write waits.
    begin
      int w0;
      int senses_before;
      int held_lines[4] = '{15'h0c00, 15'h0c01, 15'h0c02, 15'h0c03};
      wait_all("before hold", 2000);
      map_seq = 16'hfffe;
      cfg.map_ack = 16'hfffe;
      cfg.map_sync = 1'b1;
      hold_jobs = 1'b1;
      w0 = wr_done;
      for (int i = 0; i < 4; i++) queue_write(i, held_lines[i] * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
      while (map_seq != 16'h0002) @(posedge clk);
      wait_cycles(30);
      if (wr_done != w0) fail("held B: a write answered before MAP_ACK");
      if (lb_wr_held != 4'hf || !lb_arb_full || lb_arb_job.valid) fail("held B: entries not all held");
      senses_before = senses;
      @(negedge clk);
      for (int i = 0; i < 4; i++) queue_read(4 + i, held_lines[i] * 64, 7, 3, INCR, 0);
      queue_write(9, 15'h0c04 * 64, 7, 3, INCR, 0, 0, 0, 1'b0);
      for (int i = 0; i < 4; i++) queue_read(10 + i, (15'h0c10 + i) * 64, 7, 3, INCR, 0);
      while (rd_done < rd_issued) @(posedge clk);
      if (senses != senses_before + 4) fail("held B: held lines sensed, or other reads not");
      if (wr_done != w0) fail("held B: a write answered before MAP_ACK");
      @(negedge clk);
      cfg.map_ack = 16'h0000;
      wait_cycles(40);
      if (wr_done != w0 + 2) fail($sformatf("held B: %0d writes answered for MAP_ACK 0, not 2", wr_done - w0));
      @(negedge clk);
      cfg.map_ack = 16'h0002;
      while (map_seq != 16'h0003) @(posedge clk);
      wait_cycles(30);
      if (wr_done != w0 + 4) fail("held B: writes covered by MAP_ACK not answered");
      @(negedge clk);
      hold_jobs = 1'b0;
      cfg.map_ack = 16'h0003;
      wait_all("held B", 2000);
      cfg.map_sync = 1'b0;
      $display("held B: %0d writes held and released in MAP_ACK order", wr_done - w0);
    end

    own_line_over_held();
    end

    // Random traffic with backpressure and held senses
    rready_pct = 70;
    bready_pct = 60;
    stall_pct = 10;
    stall_max = 20;

    // The second pass lends the macro to reads while jobs program
    // With two banks a third pass lends at a small tSENSE, where R paces the stream
    for (int pass = 0; pass < ((BANKS > 1) ? 3 : 2); pass++) begin
      lend_reads = (pass >= 1);
      if (pass == 2) begin
        t_sense = SMALL_SENSE[0];
        cfg.timing.t_sense = 4'(t_sense);
      end
      for (int n = 0; n < (pass == 0 ? 1500 : 800); n++) begin
        int la;
        int size;
        int len;
        int burst;
        int offset;
        int kind;
        int id;
        kind = master_rand(100);
        id   = master_rand(16);
        la   = line_set[master_rand(8)];
        if (kind >= 95) la = 15'h3000 + master_rand(3);
        burst = (master_rand(3) == 0) ? WRAP : INCR;
        size  = master_rand(4);
        if (burst == WRAP) begin
          len = (1 << (1 + master_rand(4))) - 1;
          while ((len + 1) << size > 64) len = len >> 1;
          if (len == 0) len = 1;
          while ((len + 1) << size > 64) size--;
          offset = (master_rand(64) >> size) << size;
        end else begin
          offset = master_rand(64);
          len = master_rand((64 - ((offset >> size) << size)) >> size);
        end
        if (master_rand(40) == 0) begin
          // Error burst: FIXED, too long, or an illegal wrap length
          case (master_rand(
              3
          ))
            0: burst = 0;
            1: len = 64 >> size;
            default: begin
              burst = WRAP;
              len   = 2;
            end
          endcase
        end
        if (kind < 45 || kind >= 95) begin
          queue_read(id, la * 64 + offset, len, size, burst, master_rand(3));
        end else begin
          queue_write(id, la * 64 + offset, len, size, burst, master_rand(3), master_rand(4), 0,
                      master_rand(2) == 1);
        end
        if (n % 50 == 49) begin
          while (ar_queue.size() > 8 || aw_queue.size() > 8) @(posedge clk);
          @(negedge clk);
        end
      end
      wait_all("random", 50000);
    end
    lend_reads = 1'b0;
    stall_pct = 0;
    t_sense = T_SENSE;
    cfg.timing.t_sense = 4'(t_sense);
    $display(
        "random: reads %0d, writes %0d, SLVERR reads %0d, SLVERR writes %0d, senses %0d, jobs %0d, lent %0d, overlay hits %0d",
        rd_done, wr_done, slverr_reads, slverr_writes, senses, jobs, lent_reads, overlay_hits);
    if (BANKS > 1) begin
      $display(
          "two banks: %0d parked grants, %0d completed from the job's entry, %0d parked at most, %0d cycles with reads behind a parked one of their ID, %0d with parked offers of both banks",
          parked_grants, full_done, max_parked, deferred_cycles, both_parked_offers);
      if (parked_grants == 0 || full_done == 0 || deferred_cycles == 0 || both_parked_offers == 0) begin
        fail("two banks: random traffic missed parked grants, completions from the entry, reads behind parked ones or offers of both banks");
      end
    end

    // Reset in mid-traffic, then an access in the first cycle after it
    rready_pct = 100;
    bready_pct = 100;
    for (int i = 0; i < 6; i++) begin
      queue_write(i, line_set[i] * 64, 7, 3, INCR, 0, 0, 0, 1'b1);
      queue_read(i, line_set[i+1] * 64, 7, 3, INCR, 0);
    end
    wait_cycles(25);
    rst_n = 1'b0;
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    for (int id = 0; id < 16; id++) begin
      rd_out[id].delete();
      wr_out[id].delete();
    end
    wait_cycles(3);
    if (arready || awready || wready || rvalid || bvalid) fail("ready or valid high in reset");
    versions_from_array(cycle);
    rd_done = 0;
    rd_issued = 0;
    wr_done = 0;
    wr_issued = 0;
    r_in_burst = 1'b0;
    queue_read(3, line_set[0] * 64, 7, 3, INCR, 0);
    queue_write(4, line_set[2] * 64 + 16, 1, 3, INCR, 0, 0, 0, 1'b0);
    @(negedge clk);
    rst_n = 1'b1;
    wait_all("after reset", 2000);
    queue_read(5, line_set[2] * 64, 7, 3, INCR, 0);
    wait_all("after reset read back", 500);
    if (!lb_empty || !rd_idle || !wr_idle) fail("front end not idle at the end");

    // Flop enable activity while idle
    begin
      real active;
      wait_cycles(20);
      lzf_act_pkg::start();
      wait_cycles(1000);
      lzf_act_pkg::stop();
      active = lzf_act_pkg::active_percent();
      $display("idle: %.3f%% of flop enable bits active per cycle", active);
      if (active < 0.0 || active > 2.0) fail("idle flop activity over 2%");
    end

    $display("checker: %0d clean first beats timed", lzf_front_chk_pkg::first_beats);
    if (lzf_front_chk_pkg::first_beats < 100)
      fail("too few clean first beats timed by the checker");
    errors += int'(lzf_front_chk_pkg::failures);
    if (errors == 0) begin
      $display("PASS tb_front: seed %0d, %0d cycles", seed, cycle);
      $finish;
    end else begin
      $display("FAIL tb_front: %0d errors", errors);
      $fatal(1, "tb_front failed");
    end
  end

endmodule
