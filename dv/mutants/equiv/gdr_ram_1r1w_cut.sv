// Stands in for the RAM wrapper in the equivalence proof of the chain walk. Both copies read the
// same free input of the wrapper in every cycle, and the wrapper compares their ports, as eqy
// does with a black box. A free net inside this module would not do, because a hierarchical
// reference to it is not tied to the net itself.
module gdr_ram_1r1w #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

  assign rd_data_o = WIDTH'(gdr_equiv_chain.ram_data_i);

endmodule
