`include "gdr_assert.svh"

module gdr_rr_position
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
(
    input  logic                                                       clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                       start_i,
    input  gdr_rr_job_t                                                job_i,
    input  gdr_rr_rows_t                                               rows_i,
    input  logic                                                       seg_valid_i,
    output logic                                                       seg_ready_o,
    input  logic         [      ROW_W-1:0]                             seg_row_i,
    input  logic         [  SEG_CNT_W-1:0]                             seg_count_i,
    input  logic                                                       seg_last_i,
    input  logic         [  BEAT_LLRS-1:0][      LLR_W-1:0]            seg_data_i,
    output logic         [STAGE_BANKS-1:0]                             op_valid_o,
    output logic         [STAGE_BANKS-1:0][     WORD_W-3:0]            op_addr_o,
    output logic         [STAGE_BANKS-1:0][      COL_W-1:0]            op_col_o,
    output logic         [STAGE_BANKS-1:0][BLOCK_LANES-1:0][LLR_W-1:0] op_data_o,
    output logic                                                       done_o
);

  typedef struct packed {
    logic                 valid;
    logic [WORD_W-1:0]    word;
    logic [COL_W-1:0]     col;
    logic [5:0]           dst;
    logic [SEG_CNT_W-1:0] src;
    logic [SEG_CNT_W:0]   count;
  } piece_t;

  gdr_rr_cursor_t [ROWS_MAX-1:0] cursor_q;
  logic [SEG_CNT_W-1:0] offset_q;

  // piece planning: up to three consecutive words per cycle, stopping at a jump
  piece_t [MAX_PIECES-1:0] piece;
  gdr_rr_cursor_t cursor_next;
  logic [SEG_CNT_W:0] consumed;
  logic seg_done;

  function automatic logic [LANE_W-1:0] column_end(
      input logic [COL_W-1:0] col, input logic has_filler, input logic [COL_W-1:0] fill_col,
      input logic [LANE_W-1:0] fill_lane, input logic [COL_W-1:0] ncb_col,
      input logic [LANE_W-1:0] ncb_lane, input logic [ZC_W-1:0] zc);
    logic [LANE_W-1:0] limit;
    if (has_filler && (col == fill_col)) begin
      limit = fill_lane;
    end else if (col == ncb_col) begin
      limit = ncb_lane;
    end else begin
      limit = LANE_W'(zc);
    end
    return limit;
  endfunction

  always_comb begin
    gdr_rr_cursor_t cur;
    logic [SEG_CNT_W:0] left;
    logic [SEG_CNT_W:0] src;
    logic stop_chain;
    logic [LANE_W-1:0] col_end;
    logic [LANE_W:0] block_end;
    logic [LANE_W:0] stop;
    logic [LANE_W:0] room;
    logic [SEG_CNT_W:0] count;
    logic [COL_W-1:0] next_col;
    logic jump;

    cur = cursor_q[seg_row_i];
    left = (SEG_CNT_W + 1)'(seg_count_i) - (SEG_CNT_W + 1)'(offset_q);
    src = (SEG_CNT_W + 1)'(offset_q);
    stop_chain = !seg_valid_i;
    consumed = '0;
    piece = '0;

    for (int unsigned k = 0; k < MAX_PIECES; k++) begin
      col_end = column_end(
        cur.col,
        job_i.has_filler,
        job_i.fill_col,
        job_i.fill_lane,
        job_i.ncb_col,
        job_i.ncb_lane,
        job_i.zc
      );
      block_end = (LANE_W + 1)'({cur.lane[LANE_W-1:BLOCK_SHIFT], {BLOCK_SHIFT{1'b1}}}) + 1'b1;
      stop = (block_end < (LANE_W + 1)'(col_end)) ? block_end : (LANE_W + 1)'(col_end);
      room = stop - (LANE_W + 1)'(cur.lane);
      count = ((LANE_W + 1)'(left) < room) ? left : (SEG_CNT_W + 1)'(room);
      next_col = cur.col;
      jump = 1'b0;

      if (!stop_chain && (left != '0)) begin
        piece[k].valid = 1'b1;
        piece[k].word = cur.word;
        piece[k].col = cur.col;
        piece[k].dst = cur.lane[5:0];
        piece[k].src = SEG_CNT_W'(src);
        piece[k].count = count;
        left = left - count;
        src = src + count;
        consumed = consumed + count;

        if ((LANE_W + 1)'(count) < room) begin
          cur.lane = cur.lane + LANE_W'(count);
        end else if (stop == (LANE_W + 1)'(col_end)) begin
          // leave the column: next column, filler skip or wrap at ncb
          if (job_i.has_filler && (cur.col == job_i.fill_col)) begin
            next_col = job_i.kb;
            jump = 1'b1;
          end else if (cur.col == job_i.ncb_col) begin
            next_col = COL_W'(2);
            jump = 1'b1;
          end else begin
            next_col = cur.col + 1'b1;
          end
          if (job_i.has_filler && (next_col == job_i.fill_col) && (job_i.fill_lane == '0)) begin
            next_col = job_i.kb;
            jump = 1'b1;
          end else if ((next_col == job_i.ncb_col) && (job_i.ncb_lane == '0)) begin
            next_col = COL_W'(2);
            jump = 1'b1;
          end
          cur.col  = next_col;
          cur.lane = '0;
          if (!jump) begin
            cur.word = cur.word + 1'b1;
          end else if (next_col == job_i.kb) begin
            cur.word = job_i.kb_word;
          end else begin
            cur.word = '0;
          end
          stop_chain = jump;
        end else begin
          cur.lane = LANE_W'(block_end);
          cur.word = cur.word + 1'b1;
        end
      end
    end

    cursor_next = cur;
    seg_done = seg_valid_i && ((SEG_CNT_W + 1)'(offset_q) + consumed == (SEG_CNT_W + 1)'(seg_count_i));
  end

  assign seg_ready_o = seg_done;

  // plan register
  piece_t [MAX_PIECES-1:0] piece_q;
  logic [BEAT_LLRS-1:0][LLR_W-1:0] data_q;
  logic last_q;
  logic done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q <= '0;
      offset_q <= '0;
      piece_q  <= '0;
      last_q   <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      if (start_i) begin
        cursor_q <= rows_i;
        offset_q <= '0;
      end else if (seg_valid_i) begin
        cursor_q[seg_row_i] <= cursor_next;
        offset_q <= seg_done ? '0 : offset_q + SEG_CNT_W'(consumed);
      end
      piece_q <= piece;
      last_q  <= seg_done && seg_last_i;
      done_q  <= last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_valid_i) begin
      data_q <= seg_data_i;
    end
  end

  // place each piece in its bank: slot dst + i takes segment value src + i
  function automatic logic [BLOCK_LANES-1:0][LLR_W-1:0] rotate_left(
      input logic [BLOCK_LANES-1:0][LLR_W-1:0] value, input logic [5:0] amount);
    logic [BLOCK_LANES-1:0][LLR_W-1:0] result;
    result = value;
    for (int unsigned s = 0; s < 6; s++) begin
      logic [BLOCK_LANES-1:0][LLR_W-1:0] shifted;
      for (int unsigned x = 0; x < BLOCK_LANES; x++) begin
        shifted[x] = result[(x+BLOCK_LANES-(1<<s))&(BLOCK_LANES-1)];
      end
      if (amount[s]) begin
        result = shifted;
      end
    end
    return result;
  endfunction

  logic [BLOCK_LANES-1:0][LLR_W-1:0] padded;
  logic [MAX_PIECES-1:0][BLOCK_LANES-1:0][LLR_W-1:0] piece_data;
  logic [STAGE_BANKS-1:0] bank_valid;
  logic [STAGE_BANKS-1:0][WORD_W-3:0] bank_addr;
  logic [STAGE_BANKS-1:0][COL_W-1:0] bank_col;
  logic [STAGE_BANKS-1:0][BLOCK_LANES-1:0][LLR_W-1:0] bank_data;

  assign padded = {{(BLOCK_LANES - BEAT_LLRS) * LLR_W{1'b0}}, data_q};

  always_comb begin
    for (int unsigned k = 0; k < MAX_PIECES; k++) begin
      logic [BLOCK_LANES-1:0][LLR_W-1:0] rotated;
      rotated = rotate_left(padded, piece_q[k].dst - 6'(piece_q[k].src));
      for (int unsigned x = 0; x < BLOCK_LANES; x++) begin
        if ((7'(x) >= 7'(piece_q[k].dst))
            && (7'(x) < 7'(piece_q[k].dst) + 7'(piece_q[k].count))) begin
          piece_data[k][x] = rotated[x];
        end else begin
          piece_data[k][x] = '0;
        end
      end
    end
  end

  always_comb begin
    bank_valid = '0;
    bank_addr  = '0;
    bank_col   = '0;
    bank_data  = '0;
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      for (int unsigned k = 0; k < MAX_PIECES; k++) begin
        if (piece_q[k].valid && (piece_q[k].word[1:0] == 2'(b))) begin
          bank_valid[b] = 1'b1;
          bank_addr[b]  = piece_q[k].word[WORD_W-1:2];
          bank_col[b]   = piece_q[k].col;
          bank_data[b]  = piece_data[k];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_o <= '0;
      op_addr_o  <= '0;
      op_col_o   <= '0;
    end else begin
      op_valid_o <= bank_valid;
      op_addr_o  <= bank_addr;
      op_col_o   <= bank_col;
    end
  end

  always_ff @(posedge clk_i) begin
    op_data_o <= bank_data;
  end

  assign done_o = done_q;

  logic unused;
  assign unused = ^job_i;

  `GDR_ASSERT(
      one_piece_per_bank,
      (piece_q[0].valid && piece_q[1].valid) |-> (piece_q[0].word[1:0] != piece_q[1].word[1:0]))
  `GDR_ASSERT(
      pieces_distinct,
      (piece_q[0].valid && piece_q[2].valid) |-> (piece_q[0].word[1:0] != piece_q[2].word[1:0]) && (piece_q[1].word[1:0] != piece_q[2].word[1:0]))
  `GDR_ASSERT(progress, seg_valid_i |-> (consumed != '0))
  `GDR_ASSERT(
      cursor_in_buffer,
      seg_valid_i |-> (cursor_q[seg_row_i].col >= COL_W'(2)) && (cursor_q[seg_row_i].col <= job_i.ncb_col))
  `GDR_ASSERT(segment_count, seg_valid_i |-> (seg_count_i != '0) && (32'(seg_count_i) <= BEAT_LLRS))
  `GDR_ASSERT_KNOWN(op_valid_known, op_valid_o)

endmodule
