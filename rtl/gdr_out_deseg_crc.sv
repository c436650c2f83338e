`include "gdr_assert.svh"

module gdr_out_deseg_crc
  import gdr_pkg::*;
#(
    parameter int unsigned WORD_INDEX_W = 6
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // release context
    input logic                    load_i,
    input logic [            23:0] init_i,
    input logic                    multi_i,
    input logic                    last_i,
    input logic                    ok_i,
    input logic                    tb_crc16_i,
    input logic                    out_on_i,
    input logic [             7:0] fill_i,
    input logic [WORD_INDEX_W-1:0] pe_word_i,
    input logic [             7:0] pe_rem_i,

    // gathered words
    input logic                    word_valid_i,
    input logic [      DATA_W-1:0] word_data_i,
    input logic [WORD_INDEX_W-1:0] word_index_i,

    // results
    output logic        cb_ok_o,
    output logic        tb_ok_o,
    output logic [23:0] tb_crc_o
);

  localparam logic [23:0] CRC24A_POLY = 24'h864CFB;
  localparam logic [23:0] CRC24B_POLY = 24'h800063;
  localparam logic [15:0] CRC16_POLY = 16'h1021;

  logic              cb_feed;
  logic [DATA_W-1:0] cb_data;
  logic              tb_feed;
  logic [       8:0] tb_bits;
  logic [      23:0] tba_crc;
  logic [      15:0] tb16_crc;
  logic              cb_zero;
  logic              tba_zero;
  logic              tb16_zero;

  function automatic logic [DATA_W-1:0] low_bits(input logic [8:0] count);
    logic [DATA_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      mask[bit_index] = (32'(bit_index) < 32'(count));
    end
    return mask;
  endfunction

  // Code-block crc over the K' bits. Carried bits of earlier blocks are
  // cleared, which is harmless because leading zeros leave a zero-initial crc
  // unchanged.
  assign cb_feed = word_valid_i && multi_i;
  assign cb_data = (word_index_i == '0) ? (word_data_i & ~low_bits({1'b0, fill_i})) : word_data_i;

  // Transport-block crc over whole words of the payload. The partial word at
  // the payload end waits in the carry, except after the last block, where a
  // zero pad does not change the pass result.
  assign tb_feed = word_valid_i && out_on_i &&
      ((word_index_i < pe_word_i) || (last_i && (word_index_i == pe_word_i) && (pe_rem_i != '0)));
  assign tb_bits = (word_index_i == pe_word_i) ? {1'b0, pe_rem_i} : 9'd256;

  gdr_crc #(
      .CRC_W(24),
      .POLY (CRC24B_POLY)
  ) u_cb_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (load_i),
      .init_i ('0),
      .valid_i(cb_feed),
      .data_i (cb_data),
      .bits_i (9'd256),
      // only the pass flag of a code block is reported
      /* verilator lint_off PINCONNECTEMPTY */
      .crc_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .zero_o (cb_zero)
  );

  gdr_crc #(
      .CRC_W(24),
      .POLY (CRC24A_POLY)
  ) u_tb_crc24a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (load_i),
      .init_i (init_i),
      .valid_i(tb_feed),
      .data_i (word_data_i),
      .bits_i (tb_bits),
      .crc_o  (tba_crc),
      .zero_o (tba_zero)
  );

  gdr_crc #(
      .CRC_W(16),
      .POLY (CRC16_POLY)
  ) u_tb_crc16 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (load_i),
      .init_i (init_i[15:0]),
      .valid_i(tb_feed),
      .data_i (word_data_i),
      .bits_i (tb_bits),
      .crc_o  (tb16_crc),
      .zero_o (tb16_zero)
  );

  assign tb_ok_o  = out_on_i && last_i && (tb_crc16_i ? tb16_zero : tba_zero);
  assign cb_ok_o  = ok_i && (multi_i ? cb_zero : tb_ok_o);
  assign tb_crc_o = tb_crc16_i ? {8'h00, tb16_crc} : tba_crc;

`ifndef SYNTHESIS
  localparam int unsigned CONTEXT_W = 5 + 8 + WORD_INDEX_W + 8;

  logic [WORD_INDEX_W-1:0] next_index_q;
  logic                    streaming_q;
  logic [   CONTEXT_W-1:0] block_context;
  logic [   CONTEXT_W-1:0] block_context_q;

  assign block_context = {multi_i, last_i, ok_i, tb_crc16_i, out_on_i, fill_i, pe_word_i, pe_rem_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_index_q <= '0;
      streaming_q  <= 1'b0;
    end else if (load_i) begin
      next_index_q <= '0;
      streaming_q  <= 1'b0;
    end else if (word_valid_i) begin
      next_index_q <= next_index_q + 1'b1;
      streaming_q  <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_i && !streaming_q) begin
      block_context_q <= block_context;
    end
  end
`endif

  // both crcs depend on word order, and the context decides per word what is fed
  `GDR_ASSERT(words_in_order, word_valid_i |-> (word_index_i == next_index_q))
  `GDR_ASSERT(context_steady, (word_valid_i && streaming_q) |-> (block_context == block_context_q))
  `GDR_ASSERT(crc16_single_block, (word_valid_i && out_on_i) |-> !(tb_crc16_i && multi_i))

endmodule
