`ifndef GDR_PROVE_SVH
`define GDR_PROVE_SVH

// One-expression clocked properties, the form that both the Yosys proof flow
// and Verilator accept, so each property is checked by both with one text.
`define GDR_PROVE(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define GDR_PROVE_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// the first cycle is a reset cycle, because flops start from any value
`define GDR_PROVE_START \
  logic start_q = 1'b1; \
  always_ff @(posedge clk_i) start_q <= 1'b0; \
  always_comb if (start_q) assume (!rst_ni);

`endif
