// Line encoder: splits a user line into odd and even halves, adds the SEC-DED
// and BCH check bits as parallel XOR trees and Gray-maps every cell. One line
// per cycle, levels registered and valid in the cycle after the request.
module lzf_line_enc
  import lzf_pkg::*;
  import lzf_codec_tables_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  enc_req_t enc_req_i,
    output enc_res_t enc_res_o
);

  logic [ODD_K-1:0] odd_bits;
  logic [CELLS-1:0] odd_cells;
  logic [CELLS-1:0] even_cells;
  logic [DATA_CELLS-1:0] even_data;
  logic [ODD_R-1:0] odd_check;
  logic [BCH_R_T2-1:0] even_check_t2;
  logic [BCH_R_T4-1:0] even_check_t4;
  levels_t levels;
  logic valid_q;
  levels_t levels_q;

  // Split and subblock flip
  always_comb begin
    for (int i = 0; i < DATA_CELLS; i++) begin
      odd_bits[i]  = enc_req_i.data[2*i+1];
      even_data[i] = enc_req_i.data[2*i] ^ enc_req_i.flags[i/SUBBLOCK_CELLS];
    end
    odd_bits[ODD_FLAG_CELL+:FLAGS] = enc_req_i.flags;
    odd_bits[ODD_FMT_CELL] = enc_req_i.fmt;
  end

  // SEC-DED check bits
  always_comb begin
    for (int k = 0; k < ODD_R; k++) begin
      odd_check[k] = ^(odd_bits & SECDED_ROW[k][ODD_K-1:0]);
    end
  end

  // BCH check bits of both strengths
  always_comb begin
    for (int j = 0; j < BCH_R_T2; j++) begin
      even_check_t2[j] = ^(even_data & BCH_PARITY_T2[j]);
    end
    for (int j = 0; j < BCH_R_T4; j++) begin
      even_check_t4[j] = ^(even_data & BCH_PARITY_T4[j]);
    end
  end

  // Cell bits, pad at the SET level
  always_comb begin
    odd_cells = '1;
    odd_cells[ODD_K-1:0] = odd_bits;
    odd_cells[ODD_CHECK_CELL+:ODD_R] = odd_check;

    even_cells = '0;
    even_cells[DATA_CELLS-1:0] = even_data;
    if (enc_req_i.fmt == FMT_T4) begin
      even_cells[BCH_CHECK_CELL+:BCH_R_T4] = even_check_t4;
    end else begin
      even_cells[BCH_CHECK_CELL+:BCH_R_T2] = even_check_t2;
    end
  end

  // Gray map
  always_comb begin
    for (int i = 0; i < CELLS; i++) begin
      levels[LEVEL_W*i+:LEVEL_W] = {odd_cells[i], odd_cells[i] ^ even_cells[i]};
    end
  end

  // Output register
  lzf_reg #(
      .T(logic)
  ) u_valid (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (enc_req_i.valid | valid_q),
      .d    (enc_req_i.valid),
      .q    (valid_q)
  );

  lzf_reg #(
      .T(levels_t)
  ) u_levels (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (enc_req_i.valid),
      .d    (levels),
      .q    (levels_q)
  );

  assign enc_res_o.valid  = valid_q;
  assign enc_res_o.levels = levels_q;

endmodule
