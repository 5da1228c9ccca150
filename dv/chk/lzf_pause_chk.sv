// Checker bound to lzf_pcmc: a line job and the reads it lends share the macro port safely
module lzf_pause_chk
  import lzf_pkg::*;
#(
    parameter int unsigned BANKS = 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input cfg_t                    cfg_i,
    input job_grant_t              arb_pv_job,
    input logic                    pv_arb_done,
    input job_pause_t              pv_arb_pause,
    input logic                    arb_paused,
    input sense_cmd_t              arb_mp_sense,
    input sense_cmd_t              pv_mp_sense,
    input logic                    mp_pv_sense_ready,
    input pulse_cmd_t              cs_mp_pulse,
    input logic                    mp_cs_pulse_ready,
    input sense_res_t              mp_sense,
    input sense_res_t              mp_verify,
    input logic                    arb_mp_hold,
    input units_t                  cur_req_units,
    input units_t                  cur_grant_units,
    input logic        [BANKS-1:0] mac_cmd_valid_all,
    input macro_op_e   [BANKS-1:0] mac_cmd_op_all,
    input pulse_kind_e [BANKS-1:0] mac_cmd_kind_all,
    input cell_mask_t  [BANKS-1:0] mac_cmd_mask_all,
    input logic        [BANKS-1:0] mac_pulse_en_all,
    input logic        [BANKS-1:0] mac_ready_all,
    input logic                    pwr_job_clk_en,
    input logic                    pwr_host_open,
    input logic                    pwr_mp_usable
);

  // Job ownership and the lent senses. With two banks we watch the job's bank, and a read of the
  // other bank is not lent.
  localparam int unsigned COUNT_W = 8;

  logic                      held_q;
  bank_t                     job_bank_q;
  logic                      lent_q;
  logic                      lent_wait_q;
  logic        [COUNT_W-1:0] lent_left_q;
  logic                      pair_open_q;
  logic                      pv_load;
  logic                      pulse_load;
  logic                      lend;
  logic                      lent_result;
  logic        [  BANKS-1:0] sense_issue_all;
  logic        [  BANKS-1:0] sense_busy_all;

  // The job's bank on its own signals
  logic                      mac_cmd_valid;
  macro_op_e                 mac_cmd_op;
  pulse_kind_e               mac_cmd_kind;
  cell_mask_t                mac_cmd_mask;
  logic                      mac_pulse_en;
  logic                      mac_ready;
  logic                      sense_issue;
  logic                      sense_busy;

  assign mac_cmd_valid = mac_cmd_valid_all[job_bank_q];
  assign mac_cmd_op = mac_cmd_op_all[job_bank_q];
  assign mac_cmd_kind = mac_cmd_kind_all[job_bank_q];
  assign mac_cmd_mask = mac_cmd_mask_all[job_bank_q];
  assign mac_pulse_en = mac_pulse_en_all[job_bank_q];
  assign mac_ready = mac_ready_all[job_bank_q];
  assign sense_issue = sense_issue_all[job_bank_q];
  assign sense_busy = sense_busy_all[job_bank_q];

  assign pv_load = pv_mp_sense.valid && mp_pv_sense_ready;
  assign pulse_load = cs_mp_pulse.valid && mp_cs_pulse_ready;
  assign lend = held_q && arb_mp_sense.valid && ((BANKS == 1) || (arb_mp_sense.bank == job_bank_q));

  // A sense issued in cycle c has its bank busy up to c+tSENSE
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [COUNT_W-1:0] sense_left_q;

    assign sense_issue_all[b] = mac_cmd_valid_all[b] && mac_ready_all[b]
        && (mac_cmd_op_all[b] == MOP_SENSE);
    assign sense_busy_all[b] = (sense_left_q != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sense_left_q <= '0;
      end else if (sense_issue_all[b]) begin
        sense_left_q <= COUNT_W'(cfg_i.timing.t_sense);
      end else if (sense_left_q != '0) begin
        sense_left_q <= sense_left_q - 1'b1;
      end
    end

    // Only the running job pulses, and only in its own bank
    a_pulse_in_job_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        mac_pulse_en_all[b] |-> held_q && (job_bank_q == bank_t'(b)))
    else $error("pulse enable in a bank that no job holds");
  end

  // The lent sense is issued on the job's bank's pins, maybe held there by ready, and its levels
  // come tSENSE+1 cycles after the issue
  assign lent_result = lent_q && !lent_wait_q && (lent_left_q == COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
      job_bank_q <= '0;
      lent_q <= 1'b0;
      lent_wait_q <= 1'b0;
      lent_left_q <= '0;
      pair_open_q <= 1'b0;
    end else begin
      if (arb_pv_job.valid) begin
        held_q <= 1'b1;
        job_bank_q <= (BANKS > 1) ? arb_pv_job.xl.bank : '0;
      end else if (pv_arb_done) begin
        held_q <= 1'b0;
      end
      if (lend) begin
        lent_q <= 1'b1;
        lent_wait_q <= 1'b1;
      end else if (lent_wait_q && sense_issue) begin
        lent_wait_q <= 1'b0;
        lent_left_q <= COUNT_W'(cfg_i.timing.t_sense) + 1'b1;
      end else if (lent_q && (lent_left_q != '0)) begin
        lent_left_q <= lent_left_q - 1'b1;
        if (lent_left_q == COUNT_W'(1)) begin
          lent_q <= 1'b0;
        end
      end
      if (pv_load && (pv_mp_sense.tag.src == SRC_VERIFY)) begin
        pair_open_q <= (pv_mp_sense.tag.slot == rd_slot_t'(0));
      end
    end
  end

  a_lent_sense_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      lend |=> mac_cmd_valid && (mac_cmd_op == MOP_SENSE))
  else $error("lent sense not taken by the port in its grant cycle");

  // The port takes the next command in the capture cycle of a sense, a cycle before its levels
  // are broadcast, so a job command loaded while the bank is lent must be followed by the lent
  // read's levels
  a_no_job_command_while_lent :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lent_q && !lent_result && (pv_load || pulse_load)) |=> lent_result)
  else $error("job command while a lent read's sense is on the port");

  a_no_issue_under_sense :
  assert property (@(posedge clk) disable iff (!rst_n)
      sense_busy |-> !(mac_cmd_valid && mac_ready) && !mac_pulse_en)
  else $error("command or pulse while a sense is on the port");

  a_no_sense_under_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mac_cmd_valid && mac_ready && (mac_cmd_op == MOP_SENSE)) |-> !mac_pulse_en)
  else $error("sense issued while a pulse is in flight");

  a_no_lend_inside_pair :
  assert property (@(posedge clk) disable iff (!rst_n) (held_q && pair_open_q) |-> !lend)
  else $error("read lent between the two senses of a verify pair");

  // A read lent at the end of a pulse is granted after the pulse enable has fallen
  a_lent_after_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) lend |-> !mac_pulse_en)
  else $error("read lent while a pulse of the job is in flight");

  a_paused_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) arb_paused |-> held_q)
  else $error("paused status without a running job");

  // A paused job is work in progress: the block stays awake with the job's clocks on
  a_paused_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_paused |-> pwr_job_clk_en && pwr_host_open && pwr_mp_usable)
  else $error("paused job with its clocks gated, the host port closed or the macro down");

  // No host read is loaded into the job's bank unless it was decided at a pause point of the
  // job, so never in its source part nor between its last verify and its completion. The job's
  // own source senses are stream senses of its bank but not host reads.
  a_host_read_at_pause :
  assert property (@(posedge clk) disable iff (!rst_n) lend |-> $past(
      pv_arb_pause.point && !pv_arb_done
  ))
  else $error("host read sensed in the job's bank outside a pause point");

  a_hold_blocks_job :
  assert property (@(posedge clk) disable iff (!rst_n) arb_mp_hold |-> !pv_load && !pulse_load)
  else $error("job command loaded while the arbiter holds the job");

  a_verify_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      (BANKS > 1) && mp_verify.valid |-> (mp_verify.tag.src == SRC_VERIFY) && held_q)
  else $error("verify capture outside a job or with another source");

  // Current in flight stays within the grant, through pauses too, and the
  // request holds while units are granted across a pause
  function automatic int unsigned kind_weight(pulse_kind_e kind);
    units_t weight;
    unique case (kind)
      PK_RESET: weight = cfg_i.current.reset_weight;
      PK_SET:   weight = cfg_i.current.set_weight;
      default:  weight = cfg_i.current.pset_weight;
    endcase
    return (weight == '0) ? 1 : int'(weight);
  endfunction

  a_units_in_grant :
  assert property (@(posedge clk) disable iff (!rst_n) mac_pulse_en |-> $countones(
      mac_cmd_mask
  ) * kind_weight(
      mac_cmd_kind
  ) <= int'(cur_grant_units))
  else $error("units in flight over the grant");

  // The request may still fall to zero after the last pulse of a phase
  a_request_kept_in_pause :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_paused && $past(
      arb_paused
  ) && $past(
      cur_grant_units != '0
  )) |-> $stable(
      cur_req_units
  ) || (cur_req_units == '0))
  else $error("current request changed in a pause while units were granted");

endmodule
