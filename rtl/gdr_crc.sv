`include "gdr_assert.svh"

module gdr_crc #(
    parameter int unsigned CRC_W = 24,
    parameter logic [CRC_W-1:0] POLY = CRC_W'(24'h864CFB),
    parameter int unsigned DATA_W = 256,
    parameter int unsigned BITS_W = $clog2(DATA_W + 1)
) (
    input  logic              clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              load_i,
    input  logic [ CRC_W-1:0] init_i,
    input  logic              valid_i,
    input  logic [DATA_W-1:0] data_i,
    input  logic [BITS_W-1:0] bits_i,
    output logic [ CRC_W-1:0] crc_o,
    output logic              zero_o
);

  localparam int unsigned IN_W = CRC_W + DATA_W;

  typedef logic [CRC_W-1:0][IN_W-1:0] matrix_t;

  // Each row lists the inputs, state bits low and data bits above them, whose
  // exclusive or gives one bit of the next remainder. The matrix is built
  // once at elaboration by stepping the serial register symbolically.
  function automatic matrix_t crc_matrix();
    matrix_t state;
    logic [IN_W-1:0] feedback;
    logic [IN_W-1:0] data_term;
    state = '0;
    for (int unsigned bit_index = 0; bit_index < CRC_W; bit_index++) begin
      state[bit_index][bit_index] = 1'b1;
    end
    for (int unsigned step = 0; step < DATA_W; step++) begin
      data_term = '0;
      data_term[CRC_W+step] = 1'b1;
      feedback = state[CRC_W-1] ^ data_term;
      for (int bit_index = CRC_W - 1; bit_index > 0; bit_index--) begin
        state[bit_index] = state[bit_index-1] ^ (POLY[bit_index] ? feedback : '0);
      end
      state[0] = POLY[0] ? feedback : '0;
    end
    return state;
  endfunction

  localparam matrix_t MATRIX = crc_matrix();

  logic [ CRC_W-1:0] crc_d;
  logic [ CRC_W-1:0] crc_q;
  logic [DATA_W-1:0] bit_mask;
  logic [  IN_W-1:0] terms;

  // bits at and above bits_i are taken as zero
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      bit_mask[bit_index] = (BITS_W'(bit_index) < bits_i);
    end
  end

  assign terms = {data_i & bit_mask, crc_q};

  always_comb begin
    for (int unsigned row = 0; row < CRC_W; row++) begin
      crc_d[row] = ^(terms & MATRIX[row]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q <= '0;
    end else if (load_i) begin
      crc_q <= init_i;
    end else if (valid_i) begin
      crc_q <= crc_d;
    end
  end

  assign crc_o  = crc_q;
  assign zero_o = (crc_q == '0);

  `GDR_ASSERT(load_and_data_apart, !(load_i && valid_i))
  `GDR_ASSERT(bits_in_range, valid_i |-> (bits_i != '0) && (32'(bits_i) <= DATA_W))
  `GDR_ASSERT_KNOWN(valid_known, valid_i)
  `GDR_ASSERT_KNOWN(load_known, load_i)

endmodule
