`include "gdr_assert.svh"

module gdr_out_deseg_beat
  import gdr_pkg::*;
#(
    parameter int unsigned WORD_INDEX_W = 6
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // gathered words
    input  logic                    word_valid_i,
    input  logic [      DATA_W-1:0] word_data_i,
    input  logic [WORD_INDEX_W-1:0] word_index_i,
    output logic                    word_ready_o,

    // chunk of the code block
    input gdr_jid_t                       jid_i,
    input logic        [       TAG_W-1:0] tag_i,
    input gdr_status_e                    status_i,
    input logic                           tb_last_i,
    input logic                           has_output_i,
    input logic        [WORD_INDEX_W-1:0] last_word_i,
    input logic        [             8:0] last_bits_i,
    input logic        [             4:0] lo_byte_i,
    input logic        [             5:0] hi_byte_i,
    input logic        [      ADDR_W-6:0] out_base_i,
    input logic                           words_done_i,
    input logic                           cb_ok_i,
    input logic                           tb_ok_i,

    // output beats
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output gdr_out_beat_t out_o,
    output logic          last_valid_o
);

  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned OUT_BEAT_W = $bits(gdr_out_beat_t);
  localparam int unsigned WORD_ADDR_W = ADDR_W - 5;

  logic                                          beat_valid;
  logic                                          beat_is_last;
  gdr_out_beat_t                                 beat;
  logic          [                   DATA_W-1:0] beat_bits;
  logic          [                   STRB_W-1:0] beat_keep;
  logic          [                          5:0] beat_lo;
  logic          [                          5:0] beat_hi;
  logic                                          fifo_push;
  logic                                          fifo_push_ready;
  logic                                          fifo_valid;
  logic                                          fifo_pop;
  gdr_out_beat_t                                 fifo_beat;
  logic          [$clog2(BEAT_FIFO_DEPTH+1)-1:0] fifo_count;
  logic                                          last_valid_q;
  gdr_out_beat_t                                 last_beat_q;
  logic                                          last_sel;

  function automatic logic [DATA_W-1:0] low_bits(input logic [8:0] count);
    logic [DATA_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      mask[bit_index] = (32'(bit_index) < 32'(count));
    end
    return mask;
  endfunction

  // first transport-block bit of a byte is its most significant bit
  function automatic logic [DATA_W-1:0] msb_first(input logic [DATA_W-1:0] bits);
    logic [DATA_W-1:0] bytes;
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        bytes[8*byte_index+7-bit_index] = bits[8*byte_index+bit_index];
      end
    end
    return bytes;
  endfunction

  assign word_ready_o = (32'(fifo_count) + 32'(word_valid_i)) < BEAT_FIFO_DEPTH;

  // output beats, 32-byte aligned in the transport block
  assign beat_valid = word_valid_i && has_output_i && (word_index_i <= last_word_i);
  assign beat_is_last = (word_index_i == last_word_i);
  assign beat_lo = (word_index_i == '0) ? {1'b0, lo_byte_i} : 6'd0;
  assign beat_hi = beat_is_last ? hi_byte_i : 6'd32;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      beat_keep[byte_index] = (6'(byte_index) >= beat_lo) && (6'(byte_index) < beat_hi);
    end
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      beat_bits[bit_index] = word_data_i[bit_index] && beat_keep[bit_index/8];
    end
    if (beat_is_last) begin
      beat_bits = beat_bits & low_bits(last_bits_i);
    end
  end

  always_comb begin
    beat = '0;
    beat.data = msb_first(beat_bits);
    beat.keep = beat_keep;
    beat.addr = {out_base_i + WORD_ADDR_W'(word_index_i), 5'b00000};
    beat.jid = jid_i;
    beat.tag = tag_i;
    beat.status = status_i;
    beat.chunk_last = beat_is_last;
    beat.tb_last = beat_is_last && tb_last_i;
  end

  assign fifo_push = beat_valid && !beat_is_last;

  gdr_fifo #(
      .WIDTH(OUT_BEAT_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(fifo_push),
      .push_ready_o(fifo_push_ready),
      .push_data_i (beat),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_beat),
      .count_o     (fifo_count)
  );

  // the chunk's last beat waits for the crc results it carries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else if (beat_valid && beat_is_last) begin
      last_valid_q <= 1'b1;
    end else if (last_sel && out_ready_i) begin
      last_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid && beat_is_last) begin
      last_beat_q <= beat;
    end
  end

  assign last_sel = !fifo_valid && last_valid_q && words_done_i;
  assign fifo_pop = fifo_valid && out_ready_i;
  assign out_valid_o = fifo_valid || last_sel;
  assign last_valid_o = last_valid_q;

  always_comb begin
    out_o = fifo_beat;
    if (!fifo_valid) begin
      out_o = last_beat_q;
      out_o.cb_crc_ok = cb_ok_i;
      out_o.tb_crc_ok = tb_ok_i;
    end
  end

  `GDR_ASSERT(beat_fifo_room, fifo_push |-> fifo_push_ready)
  `GDR_ASSERT(single_last_beat, (beat_valid && beat_is_last) |-> !last_valid_q)
  `GDR_ASSERT_HOLD(out_hold, out_valid_o, out_ready_i, out_o)
  `GDR_ASSERT(keep_nonzero, out_valid_o |-> (out_o.keep != '0))
  `GDR_ASSERT_KNOWN(out_valid_known, out_valid_o)

endmodule
