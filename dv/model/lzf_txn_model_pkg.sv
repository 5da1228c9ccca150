// Transaction-level reference model, imported from C
package lzf_txn_model_pkg;

  // Line content states returned by lzf_txn_line_expect
  localparam int LINE_KNOWN = 0;
  localparam int LINE_BAD = 1;
  localparam int LINE_UNKNOWN = 2;

  // AXI responses
  localparam int RESP_OKAY = 0;
  localparam int RESP_EXOKAY = 1;
  localparam int RESP_SLVERR = 2;
  localparam int RESP_DECERR = 3;

  // Setup and controller reset; the bank count (1 or 2) is kept through a reset
  import "DPI-C" function void lzf_txn_init();
  import "DPI-C" function void lzf_txn_reset(
    input int inst,
    input longint time_ps
  );
  import "DPI-C" function int lzf_txn_set_banks(
    input int inst,
    input int banks
  );
  import "DPI-C" function int lzf_txn_banks(input int inst);

  // Registers
  import "DPI-C" function int lzf_txn_apb_write(
    input int inst,
    input int addr,
    input int wdata,
    input int strb
  );
  import "DPI-C" function int lzf_txn_apb_read(
    input int inst,
    input int addr,
    output int data,
    output int check_mask
  );
  import "DPI-C" function void lzf_txn_map_adopt(
    input int inst,
    input int addr,
    input int value
  );
  import "DPI-C" function void lzf_txn_map_hw_changed(input int inst);
  import "DPI-C" function void lzf_txn_set_busy(
    input int inst,
    input int busy
  );
  import "DPI-C" function int lzf_txn_host_en(input int inst);

  // Address map and burst rules
  import "DPI-C" function int lzf_txn_la_bank(
    input int inst,
    input int la
  );
  import "DPI-C" function int lzf_txn_translate(
    input int inst,
    input int la,
    output int row,
    output int region,
    output int fmt
  );
  import "DPI-C" function int lzf_txn_translate_bank(
    input int inst,
    input int la,
    output int bank,
    output int row,
    output int region,
    output int fmt
  );
  import "DPI-C" function int lzf_txn_burst_legal(
    input int addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function int lzf_txn_beat_range(
    input int addr,
    input int len,
    input int size,
    input int burst,
    input int beat,
    output int low,
    output int high
  );

  // Array content set outside the host path
  import "DPI-C" function void lzf_txn_preload(
    input int inst,
    input int la,
    input bit [511:0] data,
    input int fmt,
    input longint time_ps
  );
  import "DPI-C" function void lzf_txn_mark_bad(
    input int inst,
    input int la,
    input longint time_ps
  );
  import "DPI-C" function void lzf_txn_mark_unknown(
    input int inst,
    input int la,
    input longint time_ps
  );
  import "DPI-C" function void lzf_txn_allow_program_fail(
    input int inst,
    input int la,
    input int on
  );

  // Transactions
  import "DPI-C" function int lzf_txn_aw(
    input int inst,
    input longint time_ps,
    input int id,
    input int addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function int lzf_txn_w(
    input int handle,
    input longint time_ps,
    input int beat,
    input longint unsigned data,
    input int strb,
    input int last
  );
  import "DPI-C" function int lzf_txn_b(
    input int handle,
    input longint time_ps,
    input int resp
  );
  import "DPI-C" function int lzf_txn_ar(
    input int inst,
    input longint time_ps,
    input int id,
    input int addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function int lzf_txn_r(
    input int handle,
    input longint time_ps,
    input longint unsigned data,
    input int resp,
    input int last
  );
  import "DPI-C" function int lzf_txn_read_done(input int handle);
  import "DPI-C" function int lzf_txn_read_slverr(input int handle);

  // Expected content at the end of a test
  import "DPI-C" function int lzf_txn_next_line(
    input int inst,
    input int after
  );
  import "DPI-C" function int lzf_txn_line_expect(
    input int inst,
    input int la,
    output bit [511:0] data,
    output bit [63:0] known,
    output int fmt
  );

  import "DPI-C" function int lzf_txn_cover(input int which);

  // Line jobs and the read rule of each kind
  localparam int JOB_PROGRAM = 0;
  localparam int JOB_MOVE = 1;
  localparam int JOB_SAVE = 2;
  localparam int JOB_RESTORE = 3;

  localparam int READ_PLAIN = 0;
  localparam int READ_FROM_ENTRIES = 1;
  localparam int READ_SOURCE = 2;
  localparam int READ_HELD = 3;

  import "DPI-C" function void lzf_txn_job_begin(
    input int inst,
    input int kind,
    input int la,
    input longint time_ps
  );
  import "DPI-C" function void lzf_txn_job_end(
    input int inst,
    input longint time_ps
  );
  import "DPI-C" function int lzf_txn_read_rule(input int handle);
  import "DPI-C" function int lzf_txn_entry_byte(
    input int inst,
    input int la,
    input int offset,
    input longint time_ps
  );

  // Maintenance
  import "DPI-C" function void lzf_txn_gap_move(input int inst);
  import "DPI-C" function int lzf_txn_slot_row(
    input int inst,
    input int slot
  );
  import "DPI-C" function int lzf_txn_slot_la(
    input int inst,
    input int slot
  );
  import "DPI-C" function int lzf_txn_patrol_next(
    input int inst,
    input int slot
  );
  import "DPI-C" function int lzf_txn_map_check(input int inst);

  // Maintenance of one bank
  import "DPI-C" function void lzf_txn_gap_move_bank(
    input int inst,
    input int bank
  );
  import "DPI-C" function int lzf_txn_slot_row_bank(
    input int inst,
    input int bank,
    input int slot
  );
  import "DPI-C" function int lzf_txn_slot_la_bank(
    input int inst,
    input int bank,
    input int slot
  );
  import "DPI-C" function int lzf_txn_patrol_next_bank(
    input int inst,
    input int bank,
    input int slot
  );
  import "DPI-C" function int lzf_txn_map_check_bank(
    input int inst,
    input int bank
  );

  import "DPI-C" function string lzf_txn_message();

endpackage
