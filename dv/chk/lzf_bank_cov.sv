// Cover points of the two-bank configuration, bound to lzf_pcmc
//
// We follow the running job from its grant to its done pulse, with its kind and bank from the
// grant. Its phase is the source part until its first verify sense, then the pre-read, and after
// each pulse the kind of that pulse. A program command on another row than the first one is a
// rerun on a spare, which starts again at the pre-read. Each host read sense is then a read of the
// free bank or of the job's bank, the latter only when lent at a pause point.
module lzf_bank_cov
  import lzf_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input job_grant_t                arb_pv_job,
    input logic                      pv_arb_done,
    input sense_cmd_t                pv_mp_sense,
    input logic                      mp_pv_sense_ready,
    input pulse_cmd_t                cs_mp_pulse,
    input logic                      mp_cs_pulse_ready,
    input sense_cmd_t                arb_mp_sense,
    input logic                      arb_tel_lend,
    input rd_sense_req_t [BANKS_MAX-1:0] rd_arb_park,
    input logic          [BANKS_MAX-1:0] arb_rd_park_ack
);

  typedef enum logic [2:0] {
    PHASE_SOURCE   = 3'd0,
    PHASE_PRE_READ = 3'd1,
    PHASE_RESET    = 3'd2,
    PHASE_SET      = 3'd3,
    PHASE_PSET     = 3'd4
  } phase_e;

  typedef enum logic {
    GRANT_LENT  = 1'b0,
    GRANT_AFTER = 1'b1
  } park_grant_e;

  // Reads of the free bank by job kind, job phase and the job's bank
  covergroup free_cg with function sample (job_kind_e kind, phase_e phase, bank_t bank,
                                           logic rerun);
    cp_kind: coverpoint kind {
      bins host = {JOB_HOST};
      bins move = {JOB_MOVE};
      bins patrol = {JOB_PATROL};
      bins restore = {JOB_RESTORE};
    }
    cp_phase: coverpoint phase {
      bins source = {PHASE_SOURCE};
      bins pre_read = {PHASE_PRE_READ};
      bins set = {PHASE_SET};
      bins reset = {PHASE_RESET};
      bins pset = {PHASE_PSET};
    }
    cp_job_bank: coverpoint bank {
      bins bank0 = {1'b0};
      bins bank1 = {1'b1};
    }
    cp_rerun: coverpoint rerun {bins rerun = {1'b1};}
    kind_x_phase: cross cp_kind, cp_phase;
    bank_x_phase: cross cp_job_bank, cp_phase;
  endgroup

  // Reads of the job's bank, which are lent at a pause point of the program part
  covergroup job_bank_cg with function sample (job_kind_e kind, phase_e phase, bank_t bank);
    cp_kind: coverpoint kind {
      bins host = {JOB_HOST};
      bins move = {JOB_MOVE};
      bins patrol = {JOB_PATROL};
      bins restore = {JOB_RESTORE};
    }
    cp_phase: coverpoint phase {
      bins pre_read = {PHASE_PRE_READ};
      bins set = {PHASE_SET};
      bins reset = {PHASE_RESET};
      bins pset = {PHASE_PSET};
    }
    cp_job_bank: coverpoint bank {
      bins bank0 = {1'b0};
      bins bank1 = {1'b1};
    }
    bank_x_phase: cross cp_job_bank, cp_phase;
  endgroup

  // Parked reads granted at a pause point of their bank's job, or once their bank is free
  covergroup park_grant_cg with function sample (park_grant_e grant, bank_t bank);
    cp_grant: coverpoint grant {
      bins lent = {GRANT_LENT};
      bins after_job = {GRANT_AFTER};
    }
    cp_bank: coverpoint bank {
      bins bank0 = {1'b0};
      bins bank1 = {1'b1};
    }
    grant_x_bank: cross cp_grant, cp_bank;
  endgroup

  free_cg free_cov = new();
  job_bank_cg job_bank_cov = new();
  park_grant_cg park_grant_cov = new();

  // Running job. A pulse kind maps onto the phase two above it.
  logic      job_run;
  job_kind_e job_kind;
  bank_t     job_bank;
  phase_e    job_phase;
  logic      job_rerun;
  logic      row_seen;
  row_t      first_row;

  logic      verify_taken;
  logic      pulse_taken;
  logic      program_taken;
  row_t      program_row;

  assign verify_taken = pv_mp_sense.valid && mp_pv_sense_ready && (pv_mp_sense.tag.src == SRC_VERIFY);
  assign pulse_taken = cs_mp_pulse.valid && mp_cs_pulse_ready;
  assign program_taken = verify_taken || pulse_taken;
  assign program_row = verify_taken ? pv_mp_sense.row : cs_mp_pulse.row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_run <= 1'b0;
      job_rerun <= 1'b0;
      row_seen <= 1'b0;
      job_phase <= PHASE_SOURCE;
    end else begin
      // Host reads sensed, by the bank of the job
      if (arb_mp_sense.valid && job_run) begin
        if (arb_mp_sense.bank != job_bank) free_cov.sample(job_kind, job_phase, job_bank, job_rerun);
        else job_bank_cov.sample(job_kind, job_phase, job_bank);
      end

      // Parked reads granted
      for (int b = 0; b < BANKS_MAX; b++) begin
        if (rd_arb_park[b].valid && arb_rd_park_ack[b]) begin
          park_grant_cov.sample(arb_tel_lend ? GRANT_LENT : GRANT_AFTER, bank_t'(b));
        end
      end

      // Job span and phase
      if (arb_pv_job.valid) begin
        job_run <= 1'b1;
        job_kind <= arb_pv_job.kind;
        job_bank <= arb_pv_job.xl.bank;
        job_phase <= PHASE_SOURCE;
        job_rerun <= 1'b0;
        row_seen <= 1'b0;
      end else if (pv_arb_done) begin
        job_run <= 1'b0;
      end else if (job_run && program_taken) begin
        row_seen <= 1'b1;
        if (!row_seen) first_row <= program_row;
        if (row_seen && program_row != first_row) begin
          job_rerun <= 1'b1;
          first_row <= program_row;
          job_phase <= pulse_taken ? phase_e'(32'(cs_mp_pulse.kind) + 2) : PHASE_PRE_READ;
        end else if (pulse_taken) begin
          job_phase <= phase_e'(32'(cs_mp_pulse.kind) + 2);
        end else if (job_phase == PHASE_SOURCE) begin
          job_phase <= PHASE_PRE_READ;
        end
      end
    end
  end

endmodule
