// Source read of a line job, with the retry ladder.
//
// We sense the job's row with the region's read references and wait for the decode. While it is
// uncorrectable and the step is below LADDER_STEPS, the row is sensed again with the next step's
// offsets added to the region's codes, as a host retry does. The job owns the macro and keeps its
// translation, so a retry goes out as soon as the decode is back.
module lzf_pv_ladder
  import lzf_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       cfg_i,
    input  logic       pv_ladder_start_i,
    input  bank_t      pv_ladder_bank_i,
    input  row_t       pv_ladder_row_i,
    input  fmt_e       pv_ladder_fmt_i,
    input  ref_set_t   ref_ladder_codes_i,
    output sense_cmd_t ladder_mp_sense_o,
    input  logic       mp_ladder_sense_ready_i,
    input  dec_res_t   dec_ladder_res_i,
    output logic       ladder_pv_done_o,
    output logic       ladder_pv_uncorr_o
);

  localparam int unsigned LADDER_INDEX_W = $clog2(LADDER_STEPS_MAX);

  ladder_step_t step_q;
  logic pending_q;
  sense_cmd_t sense_q;

  // Decode of the current step
  logic sense_taken;
  logic result;
  logic uncorr;
  logic retry;
  logic sense_load;

  assign sense_taken = sense_q.valid && mp_ladder_sense_ready_i;
  assign result = pending_q && dec_ladder_res_i.valid && (dec_ladder_res_i.tag.src == SRC_JOB);
  assign uncorr = (dec_ladder_res_i.odd_status == HALF_UNCORR)
      || (dec_ladder_res_i.even_status == HALF_UNCORR);
  assign retry = result && uncorr && (step_q < cfg_i.ladder_steps);
  assign sense_load = pv_ladder_start_i || retry;

  assign ladder_pv_done_o = result && !retry;
  assign ladder_pv_uncorr_o = uncorr;

  lzf_reg #(
      .T(ladder_step_t)
  ) u_step (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sense_load),
      .d    (pv_ladder_start_i ? '0 : step_q + 1'b1),
      .q    (step_q)
  );

  lzf_reg #(
      .T(logic)
  ) u_pending (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sense_taken | result),
      .d    (sense_taken),
      .q    (pending_q)
  );

  // References of the next step
  // A retry leaves step_q below LADDER_STEPS, at most 7, so it indexes LADDER[step_q] directly
  ref_offset_t offset;
  ref_set_t step_refs;

  assign offset = pv_ladder_start_i ? '0 : cfg_i.ladder[step_q[LADDER_INDEX_W-1:0]];
  assign step_refs = ladder_refs(ref_ladder_codes_i, offset);

  // Sense command, held until the port takes it
  sense_cmd_t sense_d;

  always_comb begin
    sense_d = sense_q;
    if (sense_load) begin
      sense_d = '{
          valid: 1'b1,
          bank: pv_ladder_bank_i,
          row: pv_ladder_row_i,
          refs: step_refs,
          tag: '{
              src: SRC_JOB,
              slot: '0,
              fmt: pv_ladder_fmt_i,
              step: pv_ladder_start_i ? '0 : step_q + 1'b1
          }
      };
    end else if (sense_taken) begin
      sense_d.valid = 1'b0;
    end
  end

  lzf_reg #(
      .T(sense_cmd_t)
  ) u_sense (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (sense_load | sense_taken),
      .d    (sense_d),
      .q    (sense_q)
  );

  assign ladder_mp_sense_o = sense_q;

  // Decode fields that the job reads itself or does not need
  logic unused_dec;
  assign unused_dec = ^{
      step_q[LADDER_W-1:LADDER_INDEX_W],
      dec_ladder_res_i.tag.slot,
      dec_ladder_res_i.tag.fmt,
      dec_ladder_res_i.tag.step,
      dec_ladder_res_i.even_bits,
      dec_ladder_res_i.fmt,
      dec_ladder_res_i.flags,
      dec_ladder_res_i.solved,
      dec_ladder_res_i.data
  };

endmodule
