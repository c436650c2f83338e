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

  // The column after a cursor column, with its first word, its lane limit and whether the
  // filler column or the last column are 0, 1 or 2 columns ahead of it. Three chained steps
  // a cycle then select on these flags and compare no column.
  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [WORD_W-1:0] word;
    logic [LANE_W-1:0] limit;
    logic              jump;
    logic [2:0]        to_fill;
    logic [2:0]        to_ncb;
  } next_col_t;

  typedef struct packed {
    logic [ROW_W-1:0]                row;
    logic [SEG_CNT_W-1:0]            count;
    logic                            last;
    logic [BEAT_LLRS-1:0][LLR_W-1:0] data;
  } segment_t;

  typedef struct packed {
    logic [ZC_W-1:0]   zc;
    logic              has_filler;
    logic [COL_W-1:0]  fill_col;
    logic [LANE_W-1:0] fill_lane;
    logic [COL_W-1:0]  ncb_col;
    logic [LANE_W-1:0] ncb_lane;
  } limits_t;

  typedef struct packed {
    logic [NB_W-1:0]  nb;
    logic [COL_W-1:0] kb;
    limits_t          limits;
  } geom_t;

  // Successors of the columns next to a jump, fixed for the job, so the planner steps
  // through columns with compares on the column alone.
  typedef struct packed {
    next_col_t        after_fill;
    next_col_t        after_ncb;
    next_col_t        skip_to_kb;
    next_col_t        skip_to_start;
    logic [COL_W-1:0] fill_back3;
    logic [COL_W-1:0] ncb_back3;
  } steps_t;

  localparam int unsigned SEG_DEPTH = 2;
  localparam logic [SEG_CNT_W:0] BLOCK_ROOM = (SEG_CNT_W + 1)'(BLOCK_LANES);

  function automatic logic [LANE_W-1:0] column_limit(input logic [COL_W-1:0] col,
                                                     input limits_t limits);
    logic [LANE_W-1:0] limit;
    if (limits.has_filler && (col == limits.fill_col)) begin
      limit = limits.fill_lane;
    end else if (col == limits.ncb_col) begin
      limit = limits.ncb_lane;
    end else begin
      limit = LANE_W'(limits.zc);
    end
    return limit;
  endfunction

  // distance flags of a column
  function automatic next_col_t with_flags(input next_col_t value, input logic has_filler,
                                           input logic [COL_W-1:0] fill_col,
                                           input logic [COL_W-1:0] ncb_col);
    next_col_t result;
    result = value;
    for (int unsigned d = 0; d < 3; d++) begin
      result.to_fill[d] = has_filler && (value.col + COL_W'(d) == fill_col);
      result.to_ncb[d]  = (value.col + COL_W'(d) == ncb_col);
    end
    return result;
  endfunction

  // leave a column: next column, filler skip or wrap at ncb, then skip an empty column
  function automatic next_col_t next_column(input logic [COL_W-1:0] col, input geom_t geom);
    next_col_t result;
    logic [COL_W-1:0] next_col;
    logic jump;
    jump = 1'b0;
    if (geom.limits.has_filler && (col == geom.limits.fill_col)) begin
      next_col = geom.kb;
      jump = 1'b1;
    end else if (col == geom.limits.ncb_col) begin
      next_col = COL_W'(2);
      jump = 1'b1;
    end else begin
      next_col = col + 1'b1;
    end
    if (geom.limits.has_filler && (next_col == geom.limits.fill_col) && (geom.limits.fill_lane == '0)) begin
      next_col = geom.kb;
      jump = 1'b1;
    end else if ((next_col == geom.limits.ncb_col) && (geom.limits.ncb_lane == '0)) begin
      next_col = COL_W'(2);
      jump = 1'b1;
    end
    result.col   = next_col;
    result.word  = gdr_rr_col_word(next_col, geom.nb);
    result.limit = column_limit(next_col, geom.limits);
    result.jump  = jump;
    return with_flags(result, geom.limits.has_filler, geom.limits.fill_col, geom.limits.ncb_col);
  endfunction

  // next_column from the first word of a column, using the job's steps
  // the flags stand in for the column compares, so the columns of the limits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic next_col_t step_column(input next_col_t column, input logic [NB_W-1:0] nb,
                                            input limits_t limits, input steps_t steps);
    next_col_t result;
    result.col = column.col + 1'b1;
    result.word = column.word + WORD_W'(nb);
    result.limit = column.to_fill[1] ? limits.fill_lane
                                     : (column.to_ncb[1] ? limits.ncb_lane : LANE_W'(limits.zc));
    result.jump = 1'b0;
    result.to_fill = {limits.has_filler && (column.col == steps.fill_back3), column.to_fill[2:1]};
    result.to_ncb = {(column.col == steps.ncb_back3), column.to_ncb[2:1]};
    if (column.to_fill[0]) begin
      result = steps.after_fill;
    end else if (column.to_ncb[0]) begin
      result = steps.after_ncb;
    end else if (column.to_fill[1] && (limits.fill_lane == '0)) begin
      result = steps.skip_to_kb;
    end else if (column.to_ncb[1] && (limits.ncb_lane == '0)) begin
      result = steps.skip_to_start;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  geom_t  geom;
  steps_t steps_q;

  assign geom.nb = job_i.nb;
  assign geom.kb = job_i.kb;
  assign geom.limits.zc = job_i.zc;
  assign geom.limits.has_filler = job_i.has_filler;
  assign geom.limits.fill_col = job_i.fill_col;
  assign geom.limits.fill_lane = job_i.fill_lane;
  assign geom.limits.ncb_col = job_i.ncb_col;
  assign geom.limits.ncb_lane = job_i.ncb_lane;

  // segment queue
  segment_t                           seg_in;
  segment_t                           seg;
  logic                               seg_valid;
  logic                               seg_pop;
  logic     [$clog2(SEG_DEPTH+1)-1:0] seg_queued;

  assign seg_in.row   = seg_row_i;
  assign seg_in.count = seg_count_i;
  assign seg_in.last  = seg_last_i;
  assign seg_in.data  = seg_data_i;

  // The queue cuts the ready path back into the de-interleaver, so the planner below starts
  // from registers. Two entries keep one segment per cycle.
  gdr_fifo #(
      .WIDTH($bits(segment_t)),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(seg_valid_i),
      .push_ready_o(seg_ready_o),
      .push_data_i (seg_in),
      .pop_valid_o (seg_valid),
      .pop_ready_i (seg_pop),
      .pop_data_o  (seg),
      .count_o     (seg_queued)
  );

  // Each row keeps its cursor, the lane limit of its column, the lanes from the end of the
  // cursor's word to that limit, the room of its first piece (to the end of the word or of
  // the column) and the two columns after it.
  typedef struct packed {
    gdr_rr_cursor_t     cursor;
    logic [LANE_W-1:0]  limit;
    logic [LANE_W-1:0]  rest;
    logic [SEG_CNT_W:0] room;
    logic               at_end;
    next_col_t [1:0]    ahead;
  } row_state_t;

  // piece room at the start of a column
  function automatic logic [SEG_CNT_W:0] start_room(input logic [LANE_W-1:0] limit);
    return (limit <= LANE_W'(BLOCK_LANES)) ? (SEG_CNT_W + 1)'(limit) : BLOCK_ROOM;
  endfunction

  // lanes past the first word of a column, kept modulo the lane width like the cursor
  function automatic logic [LANE_W-1:0] first_rest(input logic [LANE_W-1:0] limit);
    return limit - LANE_W'(BLOCK_LANES);
  endfunction

  row_state_t [ROWS_MAX-1:0] row_q;

  // The row being placed is held apart, and the next row is loaded while a segment ends.
  // Rows arrive in turn from 0 to qm - 1, so the planner never waits on a row select.
  logic [ROW_W-1:0] work_row_q;
  row_state_t work_q;
  row_state_t work_next;
  logic [ROW_W-1:0] row_after;
  logic [SEG_CNT_W-1:0] offset_q;
  logic [1:0] init_q;

  // piece planning: up to three consecutive words per cycle, stopping at a jump
  piece_t [MAX_PIECES-1:0] piece;
  logic plan;
  logic seg_done;
  logic [SEG_CNT_W:0] consumed;

  assign plan = seg_valid && (init_q == '0);

  always_comb begin
    gdr_rr_cursor_t cur;
    // the cursor takes no flags, so those of ahead0 are not read
    /* verilator lint_off UNUSEDSIGNAL */
    next_col_t ahead0;
    /* verilator lint_on UNUSEDSIGNAL */
    next_col_t ahead1;
    next_col_t after1;
    next_col_t after2;
    next_col_t after3;
    logic [SEG_CNT_W:0] left0;
    logic [SEG_CNT_W:0] left1;
    logic [SEG_CNT_W:0] left2;
    logic [LANE_W-1:0] block_end;
    logic end0;
    logic end1a;
    logic end1b;
    logic end2b;
    logic [SEG_CNT_W:0] room0;
    logic [LANE_W-1:0] rest1a;
    logic [SEG_CNT_W:0] room1a;
    logic [SEG_CNT_W:0] room1b;
    logic [SEG_CNT_W:0] room1;
    logic [SEG_CNT_W:0] room2b;
    logic [SEG_CNT_W:0] room2;
    logic [SEG_CNT_W:0] take0;
    logic [SEG_CNT_W:0] take1;
    logic [SEG_CNT_W:0] take2;
    logic [SEG_CNT_W+2:0] end_of0;
    logic [SEG_CNT_W+2:0] end_of1;
    logic [SEG_CNT_W+2:0] end_of2;
    logic full0;
    logic full1;
    logic full2;
    logic has1;
    logic has2a;
    logic has2b;
    logic has2;

    cur = work_q.cursor;
    room0 = work_q.room;
    end0 = work_q.at_end;
    ahead0 = work_q.ahead[0];
    ahead1 = work_q.ahead[1];
    after1 = step_column(ahead1, geom.nb, geom.limits, steps_q);
    after2 = step_column(after1, geom.nb, geom.limits, steps_q);
    after3 = step_column(after2, geom.nb, geom.limits, steps_q);

    // rooms depend on the cursor only
    block_end = LANE_W'({cur.lane[LANE_W-1:BLOCK_SHIFT], {BLOCK_SHIFT{1'b0}}}) + LANE_W'(BLOCK_LANES);
    rest1a = work_q.rest;
    end1a = (rest1a <= LANE_W'(BLOCK_LANES));
    room1a = end1a ? (SEG_CNT_W + 1)'(rest1a) : BLOCK_ROOM;
    end1b = (ahead0.limit <= LANE_W'(BLOCK_LANES));
    room1b = start_room(ahead0.limit);
    room1 = end0 ? room1b : room1a;
    end2b = (ahead1.limit <= LANE_W'(BLOCK_LANES));
    room2b = start_room(ahead1.limit);
    room2 = end0 ? room2b : room1b;

    // The segment offsets where the pieces end are summed from registers, so the count from
    // the queue meets only parallel compares and one subtraction each. A left or full value
    // matters only when the pieces before it are full, where it equals the chained form.
    end_of0 = (SEG_CNT_W + 3)'(offset_q) + (SEG_CNT_W + 3)'(room0);
    end_of1 = end_of0 + (SEG_CNT_W + 3)'(room1);
    end_of2 = end_of1 + (SEG_CNT_W + 3)'(room2);

    // counts depend on what is left of the segment
    left0 = (SEG_CNT_W + 1)'(seg.count) - (SEG_CNT_W + 1)'(offset_q);
    left1 = (SEG_CNT_W + 1)'(seg.count) - (SEG_CNT_W + 1)'(end_of0);
    left2 = (SEG_CNT_W + 1)'(seg.count) - (SEG_CNT_W + 1)'(end_of1);
    full0 = ((SEG_CNT_W + 3)'(seg.count) >= end_of0);
    take0 = full0 ? room0 : left0;
    has1 = full0 && (left1 != '0) && !(end0 && ahead0.jump);
    full1 = ((SEG_CNT_W + 3)'(seg.count) >= end_of1);
    take1 = full1 ? room1 : left1;
    has2a = has1 && !end0 && full1 && end1a && (left2 != '0) && !ahead0.jump;
    has2b = has1 && end0 && full1 && end1b && (left2 != '0) && !ahead1.jump;
    has2 = has2a || has2b;
    full2 = ((SEG_CNT_W + 3)'(seg.count) >= end_of2);
    take2 = full2 ? room2 : left2;

    piece = '0;
    piece[0].valid = plan;
    piece[0].word = cur.word;
    piece[0].col = cur.col;
    piece[0].dst = cur.lane[5:0];
    piece[0].src = offset_q;
    piece[0].count = take0;
    piece[1].valid = plan && has1;
    piece[1].word = end0 ? ahead0.word : cur.word + 1'b1;
    piece[1].col = end0 ? ahead0.col : cur.col;
    piece[1].src = SEG_CNT_W'((SEG_CNT_W + 1)'(offset_q) + room0);
    piece[1].count = take1;
    piece[2].valid = plan && has2;
    piece[2].word = end0 ? ahead1.word : ahead0.word;
    piece[2].col = end0 ? ahead1.col : ahead0.col;
    piece[2].src = SEG_CNT_W'((SEG_CNT_W + 1)'(offset_q) + room0 + room1);
    piece[2].count = take2;

    consumed = has2 ? (room0 + room1 + take2) : (has1 ? (room0 + take1) : take0);

    // A piece that fills its column moves the cursor to the next one. A segment that ends
    // inside a piece takes all that is left of it, so the sums below use left0 to left2.
    work_next = work_q;
    if (has2b && full2) begin
      work_next = '{
          cursor: '{col: after1.col, lane: '0, word: after1.word},
          limit: after1.limit,
          rest: first_rest(after1.limit),
          room: start_room(after1.limit),
          at_end: (after1.limit <= LANE_W'(BLOCK_LANES)),
          ahead: '{after3, after2}
      };
    end else if (has2b) begin
      work_next = '{
          cursor: '{col: ahead1.col, lane: LANE_W'(left2), word: ahead1.word},
          limit: ahead1.limit,
          rest: first_rest(ahead1.limit),
          room: room2b - left2,
          at_end: end2b,
          ahead: '{after2, after1}
      };
    end else if ((has2a && full2) || (has1 && end0 && full1 && end1b)) begin
      work_next = '{
          cursor: '{col: ahead1.col, lane: '0, word: ahead1.word},
          limit: ahead1.limit,
          rest: first_rest(ahead1.limit),
          room: room2b,
          at_end: end2b,
          ahead: '{after2, after1}
      };
    end else if (has2a || (has1 && end0)) begin
      work_next = '{
          cursor: '{col: ahead0.col, lane: LANE_W'(has2a ? left2 : left1), word: ahead0.word},
          limit: ahead0.limit,
          rest: first_rest(ahead0.limit),
          room: has2a ? (room1b - left2) : (room1b - left1),
          at_end: end1b,
          ahead: '{after1, ahead1}
      };
    end else if ((has1 && full1 && end1a) || (!has1 && full0 && end0)) begin
      work_next = '{
          cursor: '{col: ahead0.col, lane: '0, word: ahead0.word},
          limit: ahead0.limit,
          rest: first_rest(ahead0.limit),
          room: room1b,
          at_end: end1b,
          ahead: '{after1, ahead1}
      };
    end else if (has1) begin
      work_next.cursor.lane = cur.lane + LANE_W'(left0);
      work_next.cursor.word = cur.word + 1'b1;
      work_next.rest = rest1a - LANE_W'(BLOCK_LANES);
      work_next.room = room1a - left1;
      work_next.at_end = end1a;
    end else if (full0) begin
      work_next.cursor.lane = block_end;
      work_next.cursor.word = cur.word + 1'b1;
      work_next.rest = rest1a - LANE_W'(BLOCK_LANES);
      work_next.room = room1a;
      work_next.at_end = end1a;
    end else begin
      work_next.cursor.lane = cur.lane + LANE_W'(left0);
      work_next.room = room0 - left0;
    end

    // the segment ends when a piece takes less than its room or nothing is left after it
    if (!full0 || (left1 == '0)) begin
      seg_done = plan;
    end else if (!has1) begin
      seg_done = 1'b0;
    end else if (!full1 || (left2 == '0)) begin
      seg_done = plan;
    end else begin
      seg_done = plan && has2 && (!full2 || (left2 == room2));
    end
  end

  assign seg_pop   = seg_done;
  assign row_after = (work_row_q == ROW_W'(job_i.qm - 1'b1)) ? '0 : work_row_q + 1'b1;

  // plan register
  piece_t [MAX_PIECES-1:0] piece_q;
  logic [BEAT_LLRS-1:0][LLR_W-1:0] data_q;
  logic last_q;
  logic done_q;

  // The job context is valid from the cycle after start, and the first segment comes at
  // least three cycles after start, so the rows are prepared in two steps.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q <= '0;
      work_row_q <= '0;
      work_q <= '0;
      steps_q <= '0;
      offset_q <= '0;
      init_q <= '0;
      piece_q <= '0;
      last_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      init_q <= {init_q[0], start_i};
      if (start_i) begin
        for (int unsigned r = 0; r < ROWS_MAX; r++) begin
          row_q[r].cursor <= rows_i[r];
        end
        offset_q <= '0;
      end else if (init_q[0]) begin
        for (int unsigned r = 0; r < ROWS_MAX; r++) begin
          logic [ LANE_W-1:0] limit;
          logic [ LANE_W-1:0] rest;
          logic [SEG_CNT_W:0] block;
          limit = column_limit(row_q[r].cursor.col, geom.limits);
          rest  = limit - row_q[r].cursor.lane;
          block = BLOCK_ROOM - (SEG_CNT_W + 1)'(row_q[r].cursor.lane[BLOCK_SHIFT-1:0]);
          row_q[r].limit <= limit;
          row_q[r].rest <= limit - (LANE_W'({row_q[r].cursor.lane[LANE_W-1:BLOCK_SHIFT],
                                              {BLOCK_SHIFT{1'b0}}}) + LANE_W'(BLOCK_LANES));
          row_q[r].at_end <= (rest <= LANE_W'(block));
          row_q[r].room <= (rest <= LANE_W'(block)) ? (SEG_CNT_W + 1)'(rest) : block;
          row_q[r].ahead[0] <= next_column(row_q[r].cursor.col, geom);
        end
        work_row_q <= '0;
        steps_q.after_fill <= next_column(geom.limits.fill_col, geom);
        steps_q.after_ncb <= next_column(geom.limits.ncb_col, geom);
        steps_q.skip_to_kb <= with_flags(
            '{
                col: geom.kb,
                word: gdr_rr_col_word(geom.kb, geom.nb),
                limit: column_limit(geom.kb, geom.limits),
                jump: 1'b1,
                to_fill: '0,
                to_ncb: '0
            },
            geom.limits.has_filler,
            geom.limits.fill_col,
            geom.limits.ncb_col
        );
        steps_q.skip_to_start <= with_flags(
            '{
                col: COL_W'(2),
                word: '0,
                limit: column_limit(COL_W'(2), geom.limits),
                jump: 1'b1,
                to_fill: '0,
                to_ncb: '0
            },
            geom.limits.has_filler,
            geom.limits.fill_col,
            geom.limits.ncb_col
        );
        steps_q.fill_back3 <= geom.limits.fill_col - COL_W'(3);
        steps_q.ncb_back3 <= geom.limits.ncb_col - COL_W'(3);
      end else if (init_q[1]) begin
        for (int unsigned r = 0; r < ROWS_MAX; r++) begin
          row_q[r].ahead[1] <= step_column(row_q[r].ahead[0], geom.nb, geom.limits, steps_q);
        end
        work_q <= row_q[0];
        work_q.ahead[1] <= step_column(row_q[0].ahead[0], geom.nb, geom.limits, steps_q);
      end else if (plan) begin
        offset_q <= seg_done ? '0 : offset_q + SEG_CNT_W'(consumed);
        work_q   <= work_next;
        if (seg_done) begin
          row_q[work_row_q] <= work_next;
          work_row_q <= row_after;
          if (row_after != work_row_q) begin
            work_q <= row_q[row_after];
          end
        end
      end
      piece_q <= piece;
      last_q  <= seg_done && seg.last;
      done_q  <= last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan) begin
      data_q <= seg.data;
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
  assign unused = ^{job_i, seg_queued};

  logic [LANE_W-1:0] block_end_now;

  assign block_end_now = LANE_W'({work_q.cursor.lane[LANE_W-1:BLOCK_SHIFT], {BLOCK_SHIFT{1'b0}}})
                         + LANE_W'(BLOCK_LANES);

  `GDR_ASSERT(
      one_piece_per_bank,
      (piece_q[0].valid && piece_q[1].valid) |-> (piece_q[0].word[1:0] != piece_q[1].word[1:0]))
  `GDR_ASSERT(
      pieces_distinct,
      (piece_q[0].valid && piece_q[2].valid) |-> (piece_q[0].word[1:0] != piece_q[2].word[1:0]) && (piece_q[1].word[1:0] != piece_q[2].word[1:0]))
  `GDR_ASSERT(progress, plan |-> (consumed != '0))
  `GDR_ASSERT(
      done_when_consumed,
      plan |-> (seg_done == ((SEG_CNT_W + 1)'(offset_q) + consumed == (SEG_CNT_W + 1)'(seg.count))))
  `GDR_ASSERT(rows_in_turn, plan |-> (seg.row == work_row_q))
  `GDR_ASSERT(cursor_in_buffer,
              plan |-> (work_q.cursor.col >= COL_W'(2)) && (work_q.cursor.col <= job_i.ncb_col))
  `GDR_ASSERT(rest_tracks_cursor, plan |-> (work_q.rest == work_q.limit - block_end_now))
  `GDR_ASSERT(cursor_inside_column,
              plan |-> (work_q.cursor.lane < work_q.limit) && (work_q.room != '0))
  `GDR_ASSERT(segment_count, seg_valid_i |-> (seg_count_i != '0) && (32'(seg_count_i) <= BEAT_LLRS))
  `GDR_ASSERT(start_when_empty, start_i |-> !seg_valid)
  `GDR_ASSERT_KNOWN(op_valid_known, op_valid_o)

endmodule
