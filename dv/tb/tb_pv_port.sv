// Macro port and array stand-in for the sequencer testbench: deterministic levels, injected faults
module tb_pv_port
  import lzf_pkg::*;
#(
    parameter int unsigned POOL = 8,
    parameter int unsigned SEED = 1
) (
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_t       cfg_i,
    input  sense_cmd_t pv_mp_sense_i,
    output logic       mp_pv_sense_ready_o,
    input  job_pause_t pause_i,
    input  pulse_cmd_t cs_mp_pulse_i,
    output logic       mp_cs_pulse_ready_o,
    output logic       mp_cs_pulse_done_o,
    output sense_res_t mp_sense_o,
    output logic       pulse_en_o,
    output pulse_cmd_t pulse_active_o
);

  // Rows of the pool, the only rows jobs may use
  row_t pool_row[POOL] = '{
      16'd0,
      16'd5,
      16'd1023,
      16'd1024,
      16'd32768,
      16'd32769,
      16'd32832,
      16'd7
  };

  // Array state and faults per pool row and cell
  logic [1:0] level[POOL][CELLS];
  int stuck[POOL][CELLS];
  int slow[POOL][CELLS];
  bit overshoot[POOL][CELLS];
  int margin[POOL][CELLS];
  bit margin_hit[CELLS];
  int pulses[3][CELLS];
  int pulse_events;
  int sense_events;

  // Knobs, set by the testbench
  int ready_stall_pct = 30;
  int margin_pct = 0;
  int noise_pct = 3;
  int lend_pct = 0;
  int lent_reads;

  int unsigned rng;

  function automatic int unsigned next_random();
    rng = rng * 32'd1664525 + 32'd1013904223;
    return rng >> 8;
  endfunction

  function automatic int row_index(row_t row);
    for (int p = 0; p < POOL; p++) begin
      if (pool_row[p] == row) return p;
    end
    $error("port: row %0d outside the pool", row);
    return 0;
  endfunction

  function automatic void init_array();
    rng = SEED * 32'd2654435761 + 1;
    for (int p = 0; p < POOL; p++) begin
      for (int c = 0; c < CELLS; c++) begin
        level[p][c] = 2'(next_random());
        stuck[p][c] = -1;
        slow[p][c] = 0;
        overshoot[p][c] = 1'b0;
        margin[p][c] = 0;
      end
    end
  endfunction

  function automatic void clear_job_counts();
    for (int c = 0; c < CELLS; c++) begin
      margin_hit[c] = 1'b0;
      for (int k = 0; k < 3; k++) pulses[k][c] = 0;
    end
    pulse_events = 0;
    sense_events = 0;
  endfunction

  function automatic void clear_faults(int p);
    for (int c = 0; c < CELLS; c++) begin
      stuck[p][c] = -1;
      slow[p][c] = 0;
      overshoot[p][c] = 1'b0;
    end
  endfunction

  // Level a verify sense returns: a cell at the edge of its band reads one level off on one side
  function automatic logic [1:0] read_level(int p, int c, ref_set_t refs);
    int value;
    value = int'(level[p][c]);
    if (refs == cfg_i.verify_lo && margin[p][c] < 0 && value > 0) value--;
    if (refs == cfg_i.verify_hi && margin[p][c] > 0 && value < 3) value++;
    return 2'(value);
  endfunction

  function automatic levels_t read_row(int p, ref_set_t refs);
    levels_t levels;
    for (int c = 0; c < CELLS; c++) levels[2*c+:2] = read_level(p, c, refs);
    return levels;
  endfunction

  function automatic void apply_pulse(int p, pulse_kind_e kind, cell_mask_t mask);
    pulse_events++;
    for (int c = 0; c < CELLS; c++) begin
      if (!mask[c]) continue;
      pulses[int'(kind)][c]++;
      if (stuck[p][c] >= 0) begin
        level[p][c] = 2'(stuck[p][c]);
        continue;
      end
      if (slow[p][c] > 0) begin
        slow[p][c]--;
        continue;
      end
      unique case (kind)
        PK_RESET: level[p][c] = LVL_RESET;
        PK_SET:   level[p][c] = LVL_SET;
        default: begin
          if (overshoot[p][c] && level[p][c] < 2'd2) begin
            level[p][c] = level[p][c] + 2'd2;
            overshoot[p][c] = 1'b0;
          end else if (level[p][c] != LVL_SET) begin
            level[p][c] = level[p][c] + 2'd1;
          end
        end
      endcase
      margin[p][c] = 0;
      if (int'(next_random() % 100) < margin_pct) begin
        margin[p][c]  = (next_random() % 2 == 0) ? -1 : 1;
        margin_hit[c] = 1'b1;
      end
    end
  endfunction

  initial begin
    init_array();
    clear_job_counts();
  end

  // Port timing: a sense shows its levels tSENSE+1 cycles after it is taken; a pulse holds pulse
  // enable for the kind's width and reports done in the cycle after enable falls
  typedef enum int {
    PORT_IDLE,
    PORT_SENSE,
    PORT_PULSE,
    PORT_GAP
  } port_state_e;

  port_state_e state;
  int counter;
  sense_cmd_t sense_cmd;
  levels_t sense_levels;
  pulse_cmd_t pulse_cmd;
  logic stall;
  logic lend_roll;
  logic lend_now;

  // A read lent at a pause point goes ahead of the job's waiting command, as the
  // arbiter's sense does at the real port
  assign lend_now = rst_n && (state == PORT_IDLE) && !stall && pause_i.point && lend_roll;
  assign mp_pv_sense_ready_o = rst_n && (state == PORT_IDLE) && !stall && !lend_now
      && pv_mp_sense_i.valid;
  assign mp_cs_pulse_ready_o = rst_n && (state == PORT_IDLE) && !stall && !lend_now
      && !pv_mp_sense_i.valid;
  assign pulse_active_o = pulse_cmd;

  function automatic int unsigned width_of(pulse_kind_e kind);
    unique case (kind)
      PK_RESET: return int'(cfg_i.timing.t_reset);
      PK_SET:   return int'(cfg_i.timing.t_set);
      default:  return int'(cfg_i.timing.t_pset);
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PORT_IDLE;
      counter <= 0;
      mp_sense_o <= '0;
      mp_cs_pulse_done_o <= 1'b0;
      pulse_en_o <= 1'b0;
      pulse_cmd <= '0;
      stall <= 1'b0;
      lend_roll <= 1'b0;
    end else begin
      mp_sense_o <= '0;
      mp_cs_pulse_done_o <= 1'b0;
      stall <= (int'(next_random() % 100) < ready_stall_pct);
      lend_roll <= (int'(next_random() % 100) < lend_pct);
      unique case (state)
        PORT_IDLE: begin
          if (lend_now) begin
            sense_cmd <= '{
                valid: 1'b1,
                bank: '0,
                row: '0,
                refs: '0,
                tag: '{src: SRC_HOST, slot: 3'(next_random()), fmt: FMT_T2, step: '0}
            };
            sense_levels <= {19{32'(next_random())}};
            lent_reads++;
            counter <= int'(cfg_i.timing.t_sense);
            state   <= PORT_SENSE;
          end else if (pv_mp_sense_i.valid && mp_pv_sense_ready_o) begin
            sense_cmd <= pv_mp_sense_i;
            sense_levels <= read_row(row_index(pv_mp_sense_i.row), pv_mp_sense_i.refs);
            sense_events++;
            counter <= int'(cfg_i.timing.t_sense);
            state   <= PORT_SENSE;
          end else if (cs_mp_pulse_i.valid && mp_cs_pulse_ready_o) begin
            pulse_cmd <= cs_mp_pulse_i;
            counter <= width_of(cs_mp_pulse_i.kind);
            pulse_en_o <= 1'b1;
            state <= PORT_PULSE;
          end else if (int'(next_random() % 100) < noise_pct) begin
            // A late host result on the shared bus, which the sequencer must ignore
            mp_sense_o <= '{
                valid: 1'b1,
                tag: '{src: SRC_HOST, slot: 3'(next_random()), fmt: FMT_T2, step: '0},
                levels: {19{32'(next_random())}}
            };
          end
        end
        PORT_SENSE: begin
          counter <= counter - 1;
          if (counter == 1) begin
            mp_sense_o <= '{valid: 1'b1, tag: sense_cmd.tag, levels: sense_levels};
            state <= PORT_IDLE;
          end
        end
        PORT_PULSE: begin
          counter <= counter - 1;
          if (counter == 1) begin
            pulse_en_o <= 1'b0;
            apply_pulse(row_index(pulse_cmd.row), pulse_cmd.kind, pulse_cmd.mask);
            state <= PORT_GAP;
          end
        end
        default: begin
          mp_cs_pulse_done_o <= 1'b1;
          pulse_cmd.valid <= 1'b0;
          state <= PORT_IDLE;
        end
      endcase
    end
  end

endmodule
