// Synchronous FIFO on lzf_reg storage with valid/ready on both sides
module lzf_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic           push_valid,
    output logic           push_ready,
    input  T               push_data,
    output logic           pop_valid,
    input  logic           pop_ready,
    output T               pop_data,
    output logic [PTR_W:0] count
);

  T entry_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W:0] count_q;
  logic push;
  logic pop;

  assign push_ready = (count_q != (PTR_W + 1)'(DEPTH));
  assign pop_valid = (count_q != '0);
  assign push = push_valid & push_ready;
  assign pop = pop_valid & pop_ready;
  assign pop_data = entry_q[rd_ptr_q];
  assign count = count_q;

  // Storage
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    lzf_reg #(
        .T(T)
    ) u_entry (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (push && (wr_ptr_q == PTR_W'(i))),
        .d    (push_data),
        .q    (entry_q[i])
    );
  end

  // Pointers
  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  lzf_reg #(
      .T(logic [PTR_W-1:0])
  ) u_wr_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (push),
      .d    (next_ptr(wr_ptr_q)),
      .q    (wr_ptr_q)
  );

  lzf_reg #(
      .T(logic [PTR_W-1:0])
  ) u_rd_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pop),
      .d    (next_ptr(rd_ptr_q)),
      .q    (rd_ptr_q)
  );

  lzf_reg #(
      .T(logic [PTR_W:0])
  ) u_count (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (push ^ pop),
      .d    (push ? count_q + 1'b1 : count_q - 1'b1),
      .q    (count_q)
  );

endmodule
