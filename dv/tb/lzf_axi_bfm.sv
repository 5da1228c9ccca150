// AXI4 master bus-functional model with its checks against the reference model
`timescale 1ns / 1ps

interface lzf_axi_if (
    input logic clk
);
  logic        rst_n;

  logic [ 3:0] awid;
  logic [20:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        awlock;
  logic [ 3:0] awcache;
  logic [ 2:0] awprot;
  logic        awvalid;
  logic        awready;

  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        wvalid;
  logic        wready;

  logic [ 3:0] bid;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;

  logic [ 3:0] arid;
  logic [20:0] araddr;
  logic [ 7:0] arlen;
  logic [ 2:0] arsize;
  logic [ 1:0] arburst;
  logic        arlock;
  logic [ 3:0] arcache;
  logic [ 2:0] arprot;
  logic        arvalid;
  logic        arready;

  logic [ 3:0] rid;
  logic [63:0] rdata;
  logic [ 1:0] rresp;
  logic        rlast;
  logic        rvalid;
  logic        rready;
endinterface

package lzf_axi_bfm_pkg;
  import tb_top_pkg::*;
  import lzf_txn_model_pkg::*;

  localparam int BURST_FIXED = 0;
  localparam int BURST_INCR = 1;
  localparam int BURST_WRAP = 2;
  localparam int IDS = 16;

  class lzf_axi_txn;
    bit write;
    int inst;
    int id;
    int addr;
    int len;
    int size;
    int burst;
    bit lock;

    // W beats to send, or R beats seen
    longint unsigned data[$];
    bit [7:0] strb[$];
    int resp[$];
    int bresp;

    // W timing: delay before the first beat, largest gap between beats,
    // W offered before the AW handshake, W held until released
    int w_delay;
    int w_gap;
    bit w_early;
    bit w_hold;

    // Progress
    int handle = -1;
    bit aw_done;
    bit done;
    bit aborted;
    int w_sent;
    longint start_ps;
    longint valid_ps = -1;
    longint aw_ps;
    longint first_beat_ps;
    longint done_ps;
    longint w_time_ps[$];

    function int beats();
      return len + 1;
    endfunction

    function string describe();
      return $sformatf(
          "%s id %0d addr 0x%06x len %0d size %0d burst %0d",
          write ? "write" : "read",
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  class lzf_axi_master;
    virtual lzf_axi_if vif;
    int inst;

    // Requests in issue order; W data follows the AW order
    lzf_axi_txn aw_queue[$];
    lzf_axi_txn w_queue[$];
    lzf_axi_txn ar_queue[$];

    // Outstanding per ID, oldest first
    lzf_axi_txn write_open[IDS][$];
    lzf_axi_txn read_open[IDS][$];

    // Backpressure: percent of cycles with RREADY or BREADY high
    int r_ready_percent = 100;
    int b_ready_percent = 100;

    // Largest idle gap between requests on AW and AR
    int aw_gap = 0;
    int ar_gap = 0;

    int epoch;
    int outstanding;
    longint completed;
    bit trace = $test$plusargs("TRACE");

    // Read channel figures
    bit r_in_burst;
    int r_burst_id;
    longint r_beats;
    longint r_first_ps;
    longint r_last_ps;
    longint read_count;
    longint write_count;
    longint slverr_reads;
    longint slverr_writes;

    function new(virtual lzf_axi_if vif, int inst);
      this.vif = vif;
      this.inst = inst;
    endfunction

    task automatic start();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready  <= 1'b0;
      vif.rready  <= 1'b0;
      vif.awcache <= '0;
      vif.awprot  <= '0;
      vif.arcache <= '0;
      vif.arprot  <= '0;
      fork
        drive_aw();
        drive_w();
        drive_ar();
        monitor_r();
        monitor_b();
        watch_reset();
      join_none
    endtask

    // Requests

    function automatic lzf_axi_txn write(input int id, input int addr, input int len,
                                         input int size, input int burst,
                                         input longint unsigned data[$], input bit [7:0] strb[$]);
      lzf_axi_txn txn = new();
      txn.write = 1'b1;
      txn.inst = inst;
      txn.id = id;
      txn.addr = addr;
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      txn.data = data;
      txn.strb = strb;
      while (txn.data.size() < txn.beats()) txn.data.push_back({$urandom, $urandom});
      while (txn.strb.size() < txn.beats()) txn.strb.push_back(8'hff);
      txn.start_ps = now_ps();
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
      outstanding++;
      write_count++;
      return txn;
    endfunction

    function automatic lzf_axi_txn read(input int id, input int addr, input int len,
                                        input int size, input int burst);
      lzf_axi_txn txn = new();
      txn.write = 1'b0;
      txn.inst = inst;
      txn.id = id;
      txn.addr = addr;
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      txn.start_ps = now_ps();
      ar_queue.push_back(txn);
      outstanding++;
      read_count++;
      return txn;
    endfunction

    // Random burst inside one line; full selects a whole-line burst
    static function automatic void random_burst(input int la, input bit full, output int addr,
                                                output int len, output int size,
                                                output int burst);
      int bytes;
      int beats;
      int offset;
      if (full) begin
        size = 3;
        len = 7;
        burst = ($urandom % 3 == 0) ? BURST_WRAP : BURST_INCR;
        offset = burst == BURST_WRAP ? 8 * ($urandom % 8) : 0;
        addr = la * 64 + offset;
        return;
      end
      size = $urandom % 4;
      bytes = 1 << size;
      if ($urandom % 3 == 0) begin
        burst = BURST_WRAP;
        do begin
          beats = 2 << ($urandom % 4);
        end while (beats * bytes > 64);
        len = beats - 1;
        offset = bytes * ($urandom % (64 / bytes));
      end else begin
        burst = BURST_INCR;
        beats = 1 + $urandom % (64 / bytes);
        if ($urandom % 2 == 0) beats = 1 + $urandom % ((beats + 3) / 4);
        len = beats - 1;
        offset = bytes * ($urandom % (64 / bytes - beats + 1));
        if (size > 0 && $urandom % 4 == 0) offset += $urandom % bytes;
      end
      addr = la * 64 + offset;
    endfunction

    // Strobes for each beat of a legal burst: the addressed lanes, sometimes thinned
    static function automatic void random_strobes(input int addr, input int len, input int size,
                                                  input int burst, input bit sparse,
                                                  ref bit [7:0] strb[$]);
      int low;
      int high;
      bit [7:0] lanes;
      strb.delete();
      for (int beat = 0; beat <= len; beat++) begin
        lanes = '0;
        if (lzf_txn_beat_range(addr, len, size, burst, beat, low, high) != 0) begin
          for (int offset = low; offset < high; offset++) lanes[offset%8] = 1'b1;
        end else begin
          lanes = 8'hff;
        end
        if (sparse) lanes &= 8'($urandom);

        // Strobes outside the beat's window, which the block must ignore
        if ($urandom % 8 == 0) lanes |= 8'($urandom);
        strb.push_back(lanes);
      end
    endfunction

    task automatic wait_cycles(input int cycles);
      repeat (cycles) @(posedge vif.clk);
    endtask

    task automatic wait_txn(input lzf_axi_txn txn, input int limit = 200000);
      int waited = 0;
      while (!txn.done && !txn.aborted) begin
        @(posedge vif.clk);
        waited++;
        if (waited == limit) begin
          report_error($sformatf("instance %0d: %s did not complete in %0d cycles", inst,
                                 txn.describe(), limit));
          return;
        end
      end
    endtask

    task automatic wait_idle(input int limit = 200000);
      int waited = 0;
      while (outstanding != 0) begin
        @(posedge vif.clk);
        waited++;
        if (waited == limit) begin
          report_error($sformatf("instance %0d: %0d transactions still open after %0d cycles",
                                 inst, outstanding, limit));
          return;
        end
      end
    endtask

    function automatic void release_w(input lzf_axi_txn txn);
      txn.w_hold = 1'b0;
    endfunction

    // Drivers

    task automatic drive_aw();
      lzf_axi_txn txn;
      int my_epoch;
      @(posedge vif.clk);
      forever begin
        while (aw_queue.size() == 0) @(posedge vif.clk);
        txn = aw_queue.pop_front();
        my_epoch = epoch;
        vif.awvalid <= 1'b1;
        vif.awid <= 4'(txn.id);
        vif.awaddr <= 21'(txn.addr);
        vif.awlen <= 8'(txn.len);
        vif.awsize <= 3'(txn.size);
        vif.awburst <= 2'(txn.burst);
        vif.awlock <= txn.lock;
        // valid_ps is the first edge that samples the request
        do begin
          @(posedge vif.clk);
          if (txn.valid_ps < 0) txn.valid_ps = now_ps();
        end while (!(vif.awready === 1'b1) && epoch == my_epoch);
        vif.awvalid <= 1'b0;
        if (epoch != my_epoch) continue;
        txn.aw_done = 1'b1;
        txn.aw_ps = now_ps();
        txn.handle = lzf_txn_aw(inst, now_ps(), txn.id, txn.addr, txn.len, txn.size, txn.burst);
        write_open[txn.id].push_back(txn);
        cover_request(txn);
        if (trace) $display("%0t: instance %0d AW %s", $realtime, inst, txn.describe());
        if (txn.w_time_ps.size() != 0 || txn.w_early && vif.wvalid === 1'b1) cover_hit("write.w_before_aw");
        for (int beat = 0; beat < txn.w_time_ps.size(); beat++) begin
          if (txn.w_time_ps[beat] < now_ps()) begin
            report_error($sformatf("instance %0d: W beat %0d of %s accepted before its AW", inst,
                                   beat, txn.describe()));
          end
          w_to_model(txn, beat, txn.w_time_ps[beat]);
        end
        if (aw_gap > 0) repeat ($urandom % (aw_gap + 1)) @(posedge vif.clk);
      end
    endtask

    // Cover points of one request at its address handshake
    function automatic void cover_request(input lzf_axi_txn txn);
      string kind = txn.write ? "write" : "read";
      if (lzf_txn_burst_legal(txn.addr, txn.len, txn.size, txn.burst) == 0) begin
        if (txn.burst == BURST_FIXED) cover_hit({kind, ".error.fixed"});
        else if (txn.burst == 3) cover_hit({kind, ".error.reserved"});
        else if (txn.size > 3) cover_hit({kind, ".error.size"});
        else if (txn.burst == BURST_WRAP) cover_hit({kind, ".error.wrap"});
        else cover_hit({kind, ".error.incr_past_line"});
        return;
      end
      cover_hit($sformatf("%s.%s.size%0d", kind, txn.burst == BURST_WRAP ? "wrap" : "incr", txn.size));
      if (txn.len == 7 && txn.size == 3) cover_hit({kind, ".full_line"});
      if ((txn.addr & ((1 << txn.size) - 1)) != 0) cover_hit({kind, ".unaligned"});
      if (txn.lock) cover_hit({kind, ".exclusive"});
      if (read_open[txn.id].size() + write_open[txn.id].size() > 1) cover_hit({kind, ".same_id_open"});
    endfunction

    function automatic void w_to_model(input lzf_axi_txn txn, input int beat, input longint time_ps);
      if (lzf_txn_w(
              txn.handle, time_ps, beat, txn.data[beat], int'(txn.strb[beat]), int'(beat == txn.len)
          ) != 0) begin
        report_error($sformatf("instance %0d: %s: %s", inst, txn.describe(), lzf_txn_message()));
      end
    endfunction

    task automatic drive_w();
      lzf_axi_txn txn;
      int my_epoch;
      @(posedge vif.clk);
      forever begin
        while (w_queue.size() == 0) @(posedge vif.clk);
        txn = w_queue[0];
        my_epoch = epoch;
        while ((txn.w_hold || (!txn.w_early && !txn.aw_done)) && epoch == my_epoch) begin
          @(posedge vif.clk);
        end
        if (epoch == my_epoch) repeat (txn.w_delay) @(posedge vif.clk);
        for (int beat = 0; beat < txn.beats() && epoch == my_epoch; beat++) begin
          if (txn.w_gap > 0) begin
            repeat ($urandom % (txn.w_gap + 1)) @(posedge vif.clk);
          end
          vif.wvalid <= 1'b1;
          vif.wdata <= txn.data[beat];
          vif.wstrb <= txn.strb[beat];
          vif.wlast <= beat == txn.len;
          do @(posedge vif.clk); while (!(vif.wready === 1'b1) && epoch == my_epoch);
          vif.wvalid <= 1'b0;
          if (epoch != my_epoch) break;
          txn.w_sent++;
          // The AW handshake may fall on this same edge, so early beats are
          // passed on by the AW driver
          if (txn.aw_done) begin
            w_to_model(txn, beat, now_ps());
          end else begin
            txn.w_time_ps.push_back(now_ps());
          end
        end
        if (epoch == my_epoch) void'(w_queue.pop_front());
      end
    endtask

    task automatic drive_ar();
      lzf_axi_txn txn;
      int my_epoch;
      @(posedge vif.clk);
      forever begin
        while (ar_queue.size() == 0) @(posedge vif.clk);
        txn = ar_queue.pop_front();
        my_epoch = epoch;
        vif.arvalid <= 1'b1;
        vif.arid <= 4'(txn.id);
        vif.araddr <= 21'(txn.addr);
        vif.arlen <= 8'(txn.len);
        vif.arsize <= 3'(txn.size);
        vif.arburst <= 2'(txn.burst);
        vif.arlock <= txn.lock;
        do begin
          @(posedge vif.clk);
          if (txn.valid_ps < 0) txn.valid_ps = now_ps();
        end while (!(vif.arready === 1'b1) && epoch == my_epoch);
        vif.arvalid <= 1'b0;
        if (epoch != my_epoch) continue;
        txn.start_ps = now_ps();
        txn.handle = lzf_txn_ar(inst, now_ps(), txn.id, txn.addr, txn.len, txn.size, txn.burst);
        read_open[txn.id].push_back(txn);
        cover_request(txn);
        if (trace) $display("%0t: instance %0d AR %s", $realtime, inst, txn.describe());
        begin
          int reads_open = 0;
          for (int id = 0; id < IDS; id++) reads_open += read_open[id].size();
          if (reads_open == 8) cover_hit("read.eight_open");
          if (reads_open > 8) report_error($sformatf("instance %0d: %0d reads accepted, above 8", inst, reads_open));
        end
        if (ar_gap > 0) repeat ($urandom % (ar_gap + 1)) @(posedge vif.clk);
      end
    endtask

    // Monitors

    task automatic monitor_r();
      lzf_axi_txn txn;
      int id;
      bit stalled = 1'b0;
      logic [71:0] stalled_beat;
      @(posedge vif.clk);
      forever begin
        vif.rready <= ($urandom % 100) < r_ready_percent;
        @(posedge vif.clk);
        if (vif.rvalid === 1'b1 && vif.rready !== 1'b1) cover_hit("read.r_backpressure");
        if (vif.rst_n !== 1'b1) begin
          if (vif.rvalid !== 1'b0) report_error($sformatf("instance %0d: RVALID in reset", inst));
          stalled = 1'b0;
          continue;
        end
        if ($isunknown(vif.rvalid)) report_error($sformatf("instance %0d: RVALID unknown", inst));

        // A stalled beat stays valid and unchanged until it is taken
        if (stalled && (vif.rvalid !== 1'b1 ||
                        {vif.rid, vif.rresp, vif.rlast, vif.rdata} !== stalled_beat)) begin
          report_error($sformatf("instance %0d: R beat changed or dropped while stalled", inst));
        end
        stalled = vif.rvalid === 1'b1 && vif.rready !== 1'b1;
        stalled_beat = {vif.rid, vif.rresp, vif.rlast, vif.rdata};
        if (!(vif.rvalid === 1'b1 && vif.rready === 1'b1)) continue;
        id = int'(vif.rid);
        if (r_in_burst && id != r_burst_id) begin
          report_error($sformatf("instance %0d: R beat of ID %0d inside a burst of ID %0d", inst,
                                 id, r_burst_id));
        end
        if (read_open[id].size() == 0) begin
          report_error($sformatf("instance %0d: R beat with ID %0d and no read open", inst, id));
          continue;
        end
        txn = read_open[id][0];
        if (txn.data.size() == 0) txn.first_beat_ps = now_ps();
        if (trace) begin
          $display("%0t: instance %0d R id %0d resp %0d last %0d data %016x", $realtime, inst, id,
                   vif.rresp, vif.rlast, vif.rdata);
        end
        txn.data.push_back(vif.rdata);
        txn.resp.push_back(int'(vif.rresp));
        if (r_beats == 0) r_first_ps = now_ps();
        r_beats++;
        r_last_ps = now_ps();
        if (lzf_txn_r(txn.handle, now_ps(), vif.rdata, int'(vif.rresp), int'(vif.rlast)) != 0) begin
          report_error($sformatf("instance %0d: %s: %s", inst, txn.describe(), lzf_txn_message()));
        end
        r_in_burst = !vif.rlast;
        r_burst_id = id;
        if (vif.rlast === 1'b1 || txn.data.size() > txn.beats()) begin
          if (vif.rlast !== 1'b1) r_in_burst = 1'b0;
          void'(read_open[id].pop_front());
          if (lzf_txn_read_slverr(txn.handle) != 0) slverr_reads++;
          if (lzf_txn_read_slverr(txn.handle) != 0) cover_hit("read.slverr");
          txn.done_ps = now_ps();
          txn.done = 1'b1;
          outstanding--;
          completed++;
        end
      end
    endtask

    task automatic monitor_b();
      lzf_axi_txn txn;
      int id;
      bit stalled = 1'b0;
      logic [5:0] stalled_response;
      @(posedge vif.clk);
      forever begin
        vif.bready <= ($urandom % 100) < b_ready_percent;
        @(posedge vif.clk);
        if (vif.bvalid === 1'b1 && vif.bready !== 1'b1) cover_hit("write.b_backpressure");
        if (vif.rst_n !== 1'b1) begin
          if (vif.bvalid !== 1'b0) report_error($sformatf("instance %0d: BVALID in reset", inst));
          stalled = 1'b0;
          continue;
        end
        if ($isunknown(vif.bvalid)) report_error($sformatf("instance %0d: BVALID unknown", inst));
        if (stalled && (vif.bvalid !== 1'b1 || {vif.bid, vif.bresp} !== stalled_response)) begin
          report_error($sformatf("instance %0d: B response changed or dropped while stalled", inst));
        end
        stalled = vif.bvalid === 1'b1 && vif.bready !== 1'b1;
        stalled_response = {vif.bid, vif.bresp};
        if (!(vif.bvalid === 1'b1 && vif.bready === 1'b1)) continue;
        id = int'(vif.bid);
        if (write_open[id].size() == 0) begin
          report_error($sformatf("instance %0d: B with ID %0d and no write open", inst, id));
          continue;
        end
        txn = write_open[id].pop_front();
        txn.bresp = int'(vif.bresp);
        if (trace) $display("%0t: instance %0d B id %0d resp %0d", $realtime, inst, id, vif.bresp);
        if (txn.bresp == RESP_SLVERR) slverr_writes++;
        if (txn.bresp == RESP_SLVERR) cover_hit("write.slverr");
        if (lzf_txn_b(txn.handle, now_ps(), txn.bresp) != 0) begin
          report_error($sformatf("instance %0d: %s: %s", inst, txn.describe(), lzf_txn_message()));
        end
        txn.done_ps = now_ps();
        txn.done = 1'b1;
        outstanding--;
        completed++;
      end
    endtask

    // A reset of the controller ends every open transaction. Requests queued
    // from now on are offered at once, also while the reset is still low.
    task automatic watch_reset();
      forever begin
        @(negedge vif.rst_n);
        epoch++;
        if (outstanding != 0) cover_hit("reset.with_open_transactions");
        for (int id = 0; id < IDS; id++) begin
          for (int k = 0; k < write_open[id].size(); k++) write_open[id][k].aborted = 1'b1;
          for (int k = 0; k < read_open[id].size(); k++) read_open[id][k].aborted = 1'b1;
          write_open[id].delete();
          read_open[id].delete();
        end
        foreach (aw_queue[k]) aw_queue[k].aborted = 1'b1;
        foreach (w_queue[k]) w_queue[k].aborted = 1'b1;
        foreach (ar_queue[k]) ar_queue[k].aborted = 1'b1;
        aw_queue.delete();
        w_queue.delete();
        ar_queue.delete();
        outstanding = 0;
        r_in_burst = 1'b0;
      end
    endtask

  endclass

endpackage
