// Decoder front: undoes the Gray map, decodes the odd half with the SEC-DED
// code and computes the even-half syndromes, all in the cycle the capture
// register presents the levels. A line whose combined syndromes are zero is
// finished here (unflipped and unmapped), any other line goes to the solver
// with its syndromes while the wrapper keeps the decoded line beside it.
// The format comes late, out of the SEC-DED correction, so the syndromes leave
// in two parts and the zero check is made for both formats before it selects.
module lzf_dec_front
  import lzf_pkg::*;
  import lzf_bch_pkg::*;
  import lzf_codec_tables_pkg::*;
(
    input  sense_res_t     mp_sense_i,
    output dec_res_t       front_res_o,
    output logic           front_decode_o,
    output logic           front_solve_o,
    output bch_syn_parts_t front_syn_o
);

  logic decode;
  logic [ODD_N-1:0] odd_cells;
  logic [CELLS-1:0] even_cells;
  logic [ODD_R-1:0] odd_syndrome;
  logic [ODD_N-1:0] odd_hit;
  logic [ODD_N-1:0] odd_fixed;
  half_status_e odd_status;
  flags_t flags;
  fmt_e fmt;
  logic [SYN_COUNT-1:0][GF_M-1:0] syn_low;
  logic [SYN_COUNT-1:0][GF_M-1:0] syn_high;
  logic zero_t2;
  logic zero_t4;
  logic even_zero;
  line_t data;

  assign decode = mp_sense_i.valid && (mp_sense_i.tag.src != SRC_VERIFY);

  // Inverse Gray map
  always_comb begin
    for (int i = 0; i < ODD_N; i++) begin
      odd_cells[i] = mp_sense_i.levels[LEVEL_W*i+1];
    end
    for (int i = 0; i < CELLS; i++) begin
      even_cells[i] = mp_sense_i.levels[LEVEL_W*i+1] ^ mp_sense_i.levels[LEVEL_W*i];
    end
  end

  // SEC-DED syndrome and single-bit correction
  always_comb begin
    for (int k = 0; k < ODD_R; k++) begin
      odd_syndrome[k] = ^(odd_cells & SECDED_ROW[k]);
    end
    for (int p = 0; p < ODD_N; p++) begin
      odd_hit[p] = (odd_syndrome == SECDED_COLUMN[p]);
    end
  end

  assign odd_fixed = odd_cells ^ odd_hit;

  always_comb begin
    if (odd_syndrome == '0) begin
      odd_status = HALF_CLEAN;
    end else if (|odd_hit) begin
      odd_status = HALF_CORR;
    end else begin
      odd_status = HALF_UNCORR;
    end
  end

  // An uncorrectable odd half has no hit, so its flags stay as sensed
  assign flags = odd_fixed[ODD_FLAG_CELL+:FLAGS];
  assign fmt   = (odd_status == HALF_UNCORR) ? mp_sense_i.tag.fmt : fmt_e'(odd_fixed[ODD_FMT_CELL]);

  // Even syndromes of the low and the high cells
  always_comb begin
    for (int s = 0; s < SYN_COUNT; s++) begin
      for (int b = 0; b < GF_M; b++) begin
        syn_low[s][b]  = ^(even_cells & BCH_SYNDROME_ROW[GF_M*s+b] & BCH_LOW_CELLS);
        syn_high[s][b] = ^(even_cells & BCH_SYNDROME_ROW[GF_M*s+b] & ~BCH_LOW_CELLS);
      end
    end
  end

  // Zero check for either format
  always_comb begin
    zero_t2 = 1'b1;
    zero_t4 = 1'b1;
    for (int s = 0; s < SYN_COUNT; s++) begin
      if (s < SYN_COUNT / 2 && syn_low[s] != '0) begin
        zero_t2 = 1'b0;
      end
      if ((syn_low[s] ^ syn_high[s]) != '0) begin
        zero_t4 = 1'b0;
      end
    end
  end

  assign even_zero = (fmt == FMT_T4) ? zero_t4 : zero_t2;

  // Unflip and unmap
  always_comb begin
    for (int i = 0; i < DATA_CELLS; i++) begin
      data[2*i+1] = odd_fixed[i];
      data[2*i]   = even_cells[i] ^ flags[i/SUBBLOCK_CELLS];
    end
  end

  always_comb begin
    front_res_o.valid       = decode && even_zero;
    front_res_o.tag         = mp_sense_i.tag;
    front_res_o.odd_status  = odd_status;
    front_res_o.even_status = HALF_CLEAN;
    front_res_o.even_bits   = '0;
    front_res_o.fmt         = fmt;
    front_res_o.flags       = flags;
    front_res_o.solved      = 1'b0;
    front_res_o.data        = data;
  end

  assign front_decode_o = decode;
  assign front_solve_o  = decode && !even_zero;

  always_comb begin
    front_syn_o.t4  = (fmt == FMT_T4);
    front_syn_o.seq = '0;
    for (int s = 0; s < SYN_COUNT; s++) begin
      front_syn_o.low[s]  = syn_low[s];
      front_syn_o.high[s] = syn_high[s];
    end
  end

endmodule
