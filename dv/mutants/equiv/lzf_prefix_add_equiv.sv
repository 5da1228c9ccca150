// Parallel-prefix adder on free operands, for proofs that cover every call of it
module lzf_prefix_add_equiv
  import lzf_pkg::*;
(
    input  prefix_add_t a,
    input  prefix_add_t b,
    output prefix_add_t sum
);

  assign sum = prefix_add(a, b);

endmodule
