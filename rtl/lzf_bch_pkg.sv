// GF(2^9) arithmetic and the types passed between the decoder stages
package lzf_bch_pkg;

  // Each stage of the decoder uses only part of the package
  // verilator lint_off UNUSEDPARAM

  import lzf_pkg::*;

  localparam int unsigned LOC_TERMS = BCH_T_MAX + 1;
  localparam int unsigned LEN_W = 4;
  localparam int unsigned SEQ_W = 2;
  localparam int unsigned SOLVER_LINES = 4;
  // Cycles of notice a search unit gives before its result, for the credit
  localparam int unsigned CHIEN_SOON_CYCLES = 2;

  // verilator lint_on UNUSEDPARAM

  typedef logic [GF_M-1:0] gf_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [SEQ_W-1:0] seq_t;

  // Odd syndromes of the even half, combined for the line format
  typedef struct packed {
    logic t4;
    seq_t seq;
    gf_t  s7;
    gf_t  s5;
    gf_t  s3;
    gf_t  s1;
  } bch_syn_t;

  // Odd syndromes of the low cells and of the high cells. A t=4 line adds the
  // two parts, a t=2 line has no high cells and stops at S3.
  typedef struct packed {
    logic                t4;
    seq_t                seq;
    gf_t [BCH_T_MAX-1:0] high;
    gf_t [BCH_T_MAX-1:0] low;
  } bch_syn_parts_t;

  // Error locator from Berlekamp-Massey
  typedef struct packed {
    logic                t4;
    seq_t                seq;
    len_t                len;
    gf_t [LOC_TERMS-1:0] lambda;
  } bch_loc_t;

  // Outcome of one root search
  typedef struct packed {
    logic                  valid;
    seq_t                  seq;
    logic                  accept;
    len_t                  len;
    logic [DATA_CELLS-1:0] flip;
  } bch_fix_t;

  // Line as the front decoded it, before the even correction
  typedef struct packed {
    seq_t         seq;
    sense_tag_t   tag;
    half_status_e odd_status;
    fmt_e         fmt;
    flags_t       flags;
    line_t        data;
  } dec_ctx_t;

  // Polynomial-basis product reduced by x^9 + x^4 + 1
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    logic [2*GF_M-2:0] product;
    product = '0;
    for (int i = 0; i < GF_M; i++) begin
      if (b[i]) begin
        product ^= (2 * GF_M - 1)'(a) << i;
      end
    end
    for (int k = 2 * GF_M - 2; k >= GF_M; k--) begin
      if (product[k]) begin
        product ^= (2 * GF_M - 1)'(GF_PRIM_POLY) << (k - GF_M);
      end
    end
    return product[GF_M-1:0];
  endfunction

  function automatic gf_t gf_square(input gf_t a);
    return gf_mul(a, a);
  endfunction

  function automatic bch_syn_t bch_syn_join(input bch_syn_parts_t parts);
    gf_t [BCH_T_MAX-1:0] syn;
    bch_syn_t joined;
    for (int s = 0; s < BCH_T_MAX; s++) begin
      if (parts.t4) begin
        syn[s] = parts.low[s] ^ parts.high[s];
      end else if (s < BCH_T_MAX / 2) begin
        syn[s] = parts.low[s];
      end else begin
        syn[s] = '0;
      end
    end
    joined.t4  = parts.t4;
    joined.seq = parts.seq;
    joined.s1  = syn[0];
    joined.s3  = syn[1];
    joined.s5  = syn[2];
    joined.s7  = syn[3];
    return joined;
  endfunction

endpackage
