`include "gdr_assert.svh"

module gdr_out_gather
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned SLOT_ADDR_W = $clog2(OUT_SLOTS * MAX_INFO_COLS),
    parameter int unsigned WORD_INDEX_W = 6
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // one code block, appended after fill_i carried bits
    input  logic                   start_i,
    input  logic [            7:0] fill_i,
    input  logic [     DATA_W-1:0] carry_i,
    input  logic [SLOT_ADDR_W-1:0] base_i,
    input  logic [       ZC_W-1:0] zc_i,
    input  logic [        K_W-1:0] kprime_i,
    output logic                   busy_o,

    // slot memory
    output logic                   slot_rd_en_o,
    output logic [SLOT_ADDR_W-1:0] slot_rd_addr_o,
    input  logic [      LANES-1:0] slot_rd_data_i,

    // aligned words, one cycle after a cycle with word_ready_i
    input  logic                    word_ready_i,
    output logic                    word_valid_o,
    output logic [      DATA_W-1:0] word_data_o,
    output logic [WORD_INDEX_W-1:0] word_index_o,
    output logic                    word_final_o
);

  localparam int unsigned PACK_W = DATA_W + LANES;
  localparam int unsigned FILL_W = $clog2(2 * DATA_W + LANES + 1);
  localparam int unsigned TAKE_W = ZC_W;
  localparam int unsigned COL_FIFO_DEPTH = 4;
  localparam int unsigned COL_ENTRY_W = LANES + TAKE_W + 1;

  typedef struct packed {
    logic              last;
    logic [TAKE_W-1:0] take;
    logic [LANES-1:0]  bits;
  } col_entry_t;

  // reader
  logic                                      read_active_q;
  logic       [             SLOT_ADDR_W-1:0] read_addr_q;
  logic       [                     K_W-1:0] read_left_q;
  logic                                      read_issue;
  logic                                      read_final;
  logic       [                  TAKE_W-1:0] read_take;
  logic                                      inflight_q;
  logic                                      inflight_last_q;
  logic       [                  TAKE_W-1:0] inflight_take_q;
  col_entry_t                                col_push;
  col_entry_t                                col_head;
  logic                                      col_valid;
  logic                                      col_pop;
  logic       [$clog2(COL_FIFO_DEPTH+1)-1:0] col_count;
  logic                                      col_push_ready;

  // packer
  logic                                      pack_active_q;
  logic                                      cols_done_q;
  logic       [                  PACK_W-1:0] acc_q;
  logic       [                  PACK_W-1:0] acc_d;
  logic       [                  FILL_W-1:0] fill_q;
  logic       [                  FILL_W-1:0] fill_after;
  logic                                      emit;
  logic                                      emit_final;
  logic       [            WORD_INDEX_W-1:0] index_q;
  logic                                      word_valid_q;
  logic       [                  DATA_W-1:0] word_data_q;
  logic       [            WORD_INDEX_W-1:0] word_index_q;
  logic                                      word_final_q;

  function automatic logic [LANES-1:0] low_lanes(input logic [TAKE_W-1:0] count);
    logic [LANES-1:0] mask;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      mask[lane] = (32'(lane) < 32'(count));
    end
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] low_bits(input logic [7:0] count);
    logic [DATA_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      mask[bit_index] = (32'(bit_index) < 32'(count));
    end
    return mask;
  endfunction

  // column reads, one per cycle while the fifo has room
  assign read_final = (read_left_q <= K_W'(zc_i));
  assign read_take = read_final ? TAKE_W'(read_left_q) : zc_i;
  assign read_issue = read_active_q && (32'(col_count) + 32'(inflight_q) < COL_FIFO_DEPTH);

  assign slot_rd_en_o = read_issue;
  assign slot_rd_addr_o = read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_active_q <= 1'b0;
      inflight_q <= 1'b0;
    end else begin
      if (start_i) begin
        read_active_q <= 1'b1;
      end else if (read_issue && read_final) begin
        read_active_q <= 1'b0;
      end
      inflight_q <= read_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      read_addr_q <= base_i;
      read_left_q <= kprime_i;
    end else if (read_issue) begin
      read_addr_q <= read_addr_q + 1'b1;
      read_left_q <= read_left_q - K_W'(read_take);
    end
    if (read_issue) begin
      inflight_take_q <= read_take;
      inflight_last_q <= read_final;
    end
  end

  // lanes at and above the column's bit count are cleared here
  always_comb begin
    col_push.last = inflight_last_q;
    col_push.take = inflight_take_q;
    col_push.bits = slot_rd_data_i & low_lanes(inflight_take_q);
  end

  gdr_fifo #(
      .WIDTH(COL_ENTRY_W),
      .DEPTH(COL_FIFO_DEPTH)
  ) u_col_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(inflight_q),
      .push_ready_o(col_push_ready),
      .push_data_i (col_push),
      .pop_valid_o (col_valid),
      .pop_ready_i (col_pop),
      .pop_data_o  (col_head),
      .count_o     (col_count)
  );

  // Words leave whenever 256 bits are held. A column is appended only when
  // the fill after this cycle's word is below 256, so the shift amount is
  // always the low byte of the fill.
  assign emit = pack_active_q && word_ready_i &&
      ((fill_q >= FILL_W'(DATA_W)) || (cols_done_q && (fill_q != '0)));
  assign emit_final = emit && cols_done_q && (fill_q <= FILL_W'(DATA_W));
  assign fill_after = emit ? fill_q - FILL_W'(DATA_W) : fill_q;
  assign col_pop = pack_active_q && !cols_done_q && col_valid &&
      (emit ? (fill_q < FILL_W'(2 * DATA_W)) : (fill_q < FILL_W'(DATA_W)));

  always_comb begin
    acc_d = emit ? (acc_q >> DATA_W) : acc_q;
    if (col_pop) begin
      acc_d = acc_d | (PACK_W'(col_head.bits) << fill_q[7:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_active_q <= 1'b0;
      cols_done_q <= 1'b0;
      fill_q <= '0;
      index_q <= '0;
      word_valid_q <= 1'b0;
      word_final_q <= 1'b0;
    end else begin
      if (start_i) begin
        pack_active_q <= 1'b1;
        cols_done_q <= 1'b0;
        fill_q <= FILL_W'(fill_i);
        index_q <= '0;
      end else begin
        if (emit_final) begin
          pack_active_q <= 1'b0;
        end
        if (col_pop && col_head.last) begin
          cols_done_q <= 1'b1;
        end
        fill_q <= (emit_final ? '0 : fill_after) + (col_pop ? FILL_W'(col_head.take) : '0);
        if (emit) begin
          index_q <= index_q + 1'b1;
        end
      end
      word_valid_q <= emit;
      word_final_q <= emit_final;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      acc_q <= PACK_W'(carry_i & low_bits(fill_i));
    end else begin
      acc_q <= acc_d;
    end
    if (emit) begin
      word_data_q  <= acc_q[DATA_W-1:0];
      word_index_q <= index_q;
    end
  end

  assign word_valid_o = word_valid_q;
  assign word_data_o = word_data_q;
  assign word_index_o = word_index_q;
  assign word_final_o = word_final_q;
  assign busy_o = read_active_q || inflight_q || col_valid || pack_active_q || word_valid_q;

  `GDR_ASSERT(start_when_idle, start_i |-> !busy_o)
  `GDR_ASSERT(column_fifo_room, inflight_q |-> col_push_ready)
  `GDR_ASSERT(fill_in_range, 32'(fill_q) <= PACK_W)
  `GDR_ASSERT(zc_nonzero, read_active_q |-> (zc_i != '0) && (32'(zc_i) <= LANES))
  `GDR_ASSERT(kprime_nonzero, start_i |-> (kprime_i != '0))
  `GDR_ASSERT_KNOWN(word_valid_known, word_valid_o)

endmodule
