`include "gdr_assert.svh"

module gdr_rr_writeback
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
(
    input  logic                                      clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         [ NUM_QUEUES-1:0]            flush_active_i,
    input  logic                                      job_valid_i,
    output logic                                      job_ready_o,
    input  gdr_rr_job_t                               job_i,
    output logic                                      rd_stream_o,
    output logic                                      rd_valid_o,
    output logic                                      rd_slot_o,
    output logic         [     WORD_W-1:0]            rd_word_o,
    input  logic         [BLOCK_LANES-1:0][LLR_W-1:0] rd_data_i,
    output logic                                      wb_valid_o,
    input  logic                                      wb_ready_i,
    output gdr_harq_wb_t                              wb_o,
    output logic                                      free_o,
    output logic                                      free_slot_o
);

  localparam int unsigned PAGE_WORDS_W = 6;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_EMPTY,
    ST_NEXT,
    ST_DIV,
    ST_STREAM,
    ST_FINISH
  } state_e;

  state_e state_q;
  gdr_rr_job_t job_q;
  logic slot_q;
  logic [MAX_CB_PAGES-1:0] mask_q;
  gdr_rr_cursor_t cursor_q;
  logic [BLOCK_SHIFT:0] block_len_q;
  logic [POS_W-1:0] run_left_q;
  logic [PAGE_W-1:0] out_page_q;
  logic [PAGE_WORDS_W-1:0] out_word_q;
  logic [PAGE_W-1:0] run_last_q;

  // next run of touched pages
  logic [PAGE_W-1:0] first_page;
  logic [PAGE_W-1:0] last_page;
  logic any_page;

  always_comb begin
    logic in_run;
    first_page = '0;
    last_page = '0;
    any_page = 1'b0;
    in_run = 1'b0;
    for (int unsigned p = 0; p < MAX_CB_PAGES; p++) begin
      if (mask_q[p] && !any_page) begin
        first_page = PAGE_W'(p);
        any_page = 1'b1;
        in_run = 1'b1;
      end
      if (in_run && mask_q[p]) begin
        last_page = PAGE_W'(p);
      end else if (any_page) begin
        in_run = 1'b0;
      end
    end
  end

  function automatic logic [POS_W-1:0] page_start(input logic [PAGE_W-1:0] page);
    return (POS_W'(page) << 11) + (POS_W'(page) << 9) + (POS_W'(page) << 7);
  endfunction

  logic div_start;
  logic div_done;
  logic div_busy;
  logic [COL_W-1:0] div_quot;
  logic [POS_W-1:0] div_rem;

  assign div_start = (state_q == ST_NEXT) && any_page;

  gdr_rr_divider #(
      .DIVIDEND_W(POS_W),
      .DIVISOR_W (ZC_W),
      .QUOT_W    (COL_W)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (page_start(first_page) + POS_W'({job_q.zc, 1'b0})),
      .divisor_i  (job_q.zc),
      .busy_o     (div_busy),
      .done_o     (div_done),
      .quotient_o (div_quot),
      .remainder_o(div_rem)
  );

  // block reads feed a gearbox that cuts 42-value words
  logic [LANE_W:0] block_end;
  logic [LANE_W:0] block_stop;
  logic [GEAR_W:0] issue_count;
  logic issue;
  logic issue_read;
  logic pend_valid_q;
  logic pend_read_q;
  logic [GEAR_W:0] pend_count_q;
  logic [GEAR_W-1:0] pend_skip_q;
  logic [GEAR_W:0] gear_fill;
  logic gear_pop;
  logic [HARQ_WORD_LLRS-1:0][LLR_W-1:0] gear_out;
  logic [BLOCK_LANES-1:0][LLR_W-1:0] push_data;

  assign block_end = (LANE_W + 1)'({cursor_q.lane[LANE_W-1:BLOCK_SHIFT], {BLOCK_SHIFT{1'b1}}}) + 1'b1;
  assign block_stop = (block_end < (LANE_W + 1)'(job_q.zc)) ? block_end : (LANE_W + 1)'(job_q.zc);

  // length of the block that starts at a lane
  function automatic logic [BLOCK_SHIFT:0] first_len(input logic [LANE_W-1:0] lane,
                                                     input logic [ZC_W-1:0] zc);
    logic [LANE_W:0] stop;
    stop = (LANE_W + 1)'({lane[LANE_W-1:BLOCK_SHIFT], {BLOCK_SHIFT{1'b1}}}) + 1'b1;
    if (stop > (LANE_W + 1)'(zc)) begin
      stop = (LANE_W + 1)'(zc);
    end
    return (BLOCK_SHIFT + 1)'(stop - (LANE_W + 1)'(lane));
  endfunction

  // the shorter of a length and what is left of the run
  function automatic logic [GEAR_W:0] run_count(input logic [BLOCK_SHIFT:0] len,
                                                input logic [POS_W-1:0] left);
    if ((left[POS_W-1:BLOCK_SHIFT+1] == '0) && (left[BLOCK_SHIFT:0] < len)) begin
      return (GEAR_W + 1)'(left[BLOCK_SHIFT:0]);
    end
    return (GEAR_W + 1)'(len);
  endfunction

  // past the end of the buffer the page is padded with zeros
  logic in_buffer;
  logic [GEAR_W:0] block_count;
  logic [GEAR_W:0] pad_count;

  assign in_buffer = (cursor_q.col < job_q.ncb_col)
                     || ((cursor_q.col == job_q.ncb_col) && (cursor_q.lane < job_q.ncb_lane));
  assign block_count = run_count(block_len_q, run_left_q);
  assign pad_count = run_count((BLOCK_SHIFT + 1)'(BLOCK_LANES), run_left_q);
  assign issue_count = in_buffer ? block_count : pad_count;
  assign issue_read = issue && in_buffer;

  assign rd_stream_o = (state_q == ST_STREAM);
  assign rd_valid_o = issue_read;
  assign rd_slot_o = slot_q;
  assign rd_word_o = cursor_q.word;
  assign push_data = pend_read_q ? rd_data_i : '0;

  // output queue
  logic out_push;
  gdr_harq_wb_t out_beat;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_free;
  logic run_done;
  logic final_word;

  gdr_fifo #(
      .WIDTH($bits(gdr_harq_wb_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(out_push),
      .push_ready_o(out_free),
      .push_data_i (out_beat),
      .pop_valid_o (wb_valid_o),
      .pop_ready_i (wb_ready_i),
      .pop_data_o  (wb_o),
      .count_o     (out_count)
  );

  always_comb begin
    out_push = 1'b0;
    out_beat = '0;
    out_beat.jid = job_q.jid;
    if ((state_q == ST_EMPTY) && out_free) begin
      out_push = 1'b1;
      out_beat.empty = 1'b1;
      out_beat.last = 1'b1;
    end else if (gear_pop) begin
      out_push = 1'b1;
      out_beat.page = out_page_q;
      out_beat.word = out_word_q;
      out_beat.last = final_word;
      out_beat.data = DATA_W'(gear_out);
    end
  end

  // A read is issued when its block fits next cycle, counting this cycle's pop and a pop next
  // cycle that the output queue already has room for. Counting only the fill left the gearbox
  // short of a word every other cycle. The room is formed from the gearbox state alone and both
  // possible counts are compared with it, so the cursor only selects the result.
  logic [GEAR_W+1:0] fill_next;
  logic pop_next;
  logic [GEAR_W+1:0] fill_limit;
  logic [GEAR_W+1:0] room;
  logic block_fits;
  logic pad_fits;

  assign fill_next = (GEAR_W + 2)'(gear_fill) + (pend_valid_q ? (GEAR_W + 2)'(pend_count_q) : '0)
                     - (gear_pop ? (GEAR_W + 2)'(HARQ_WORD_LLRS) : '0);
  assign pop_next = (fill_next >= (GEAR_W + 2)'(HARQ_WORD_LLRS))
                    && ((32'(out_count) + 32'(gear_pop)) < OUT_DEPTH);
  assign fill_limit = (GEAR_W + 2)'(GEAR_SLOTS + (pop_next ? HARQ_WORD_LLRS : 0));
  assign room = fill_limit - fill_next;
  assign block_fits = (fill_next <= fill_limit) && ((GEAR_W + 2)'(block_count) <= room);
  assign pad_fits = (fill_next <= fill_limit) && ((GEAR_W + 2)'(pad_count) <= room);
  assign issue = (state_q == ST_STREAM) && (run_left_q != '0)
                 && (in_buffer ? block_fits : pad_fits);

  assign gear_pop = (state_q == ST_STREAM) && out_free
                    && (gear_fill >= (GEAR_W + 1)'(HARQ_WORD_LLRS));
  assign run_done = gear_pop && (out_page_q == run_last_q) && (out_word_q == '1);
  assign final_word = run_done && ((mask_q & ~((MAX_CB_PAGES'(1) << (32'(run_last_q) + 1)) - 1'b1)) == '0);

  gdr_rr_gearbox #(
      .IN_N (BLOCK_LANES),
      .OUT_N(HARQ_WORD_LLRS)
  ) u_gearbox (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (state_q == ST_NEXT),
      .push_i      (pend_valid_q),
      .push_count_i(pend_count_q),
      .push_skip_i (pend_skip_q),
      .push_data_i (push_data),
      .pop_i       (gear_pop),
      .pop_count_i ((GEAR_W + 1)'(HARQ_WORD_LLRS)),
      .pop_offset_i('0),
      .pop_data_o  (gear_out),
      .fill_o      (gear_fill)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      job_q <= '0;
      slot_q <= 1'b0;
      mask_q <= '0;
      cursor_q <= '0;
      block_len_q <= '0;
      run_left_q <= '0;
      out_page_q <= '0;
      out_word_q <= '0;
      run_last_q <= '0;
      pend_valid_q <= 1'b0;
      pend_read_q <= 1'b0;
      pend_count_q <= '0;
      pend_skip_q <= '0;
    end else begin
      pend_valid_q <= issue;
      pend_read_q  <= issue_read;
      pend_count_q <= issue_count;
      pend_skip_q  <= in_buffer ? GEAR_W'(cursor_q.lane[BLOCK_SHIFT-1:0]) : '0;

      unique case (state_q)
        ST_IDLE: begin
          if (job_valid_i) begin
            job_q  <= job_i;
            mask_q <= job_i.touched;
            // a flushed queue stores nothing: one empty beat closes the job
            if ((job_i.harq_act == HARQ_NONE) || flush_active_i[job_i.jid.queue]) begin
              state_q <= ST_EMPTY;
            end else begin
              state_q <= ST_NEXT;
            end
          end
        end
        ST_EMPTY: begin
          if (out_free) begin
            state_q <= ST_FINISH;
          end
        end
        ST_NEXT: begin
          if (any_page) begin
            out_page_q <= first_page;
            out_word_q <= '0;
            run_last_q <= last_page;
            run_left_q <= page_start(last_page - first_page + 1'b1);
            state_q <= ST_DIV;
          end else begin
            state_q <= ST_FINISH;
          end
        end
        ST_DIV: begin
          if (div_done) begin
            cursor_q.col <= div_quot;
            cursor_q.lane <= LANE_W'(div_rem);
            block_len_q <= first_len(LANE_W'(div_rem), job_q.zc);
            cursor_q.word <= gdr_rr_col_word(div_quot, job_q.nb) + WORD_W'(div_rem >> BLOCK_SHIFT);
            state_q <= ST_STREAM;
          end
        end
        ST_STREAM: begin
          if (issue) begin
            run_left_q <= run_left_q - POS_W'(issue_count);
          end
          if (issue_read) begin
            cursor_q.word <= cursor_q.word + 1'b1;
            if (block_stop == (LANE_W + 1)'(job_q.zc)) begin
              cursor_q.col  <= cursor_q.col + 1'b1;
              cursor_q.lane <= '0;
              block_len_q   <= first_len('0, job_q.zc);
            end else begin
              cursor_q.lane <= LANE_W'(block_stop);
              block_len_q   <= first_len(LANE_W'(block_stop), job_q.zc);
            end
          end
          if (gear_pop) begin
            out_word_q <= out_word_q + 1'b1;
            if (out_word_q == '1) begin
              out_page_q <= out_page_q + 1'b1;
            end
          end
          if (run_done) begin
            for (int unsigned p = 0; p < MAX_CB_PAGES; p++) begin
              if (PAGE_W'(p) <= run_last_q) begin
                mask_q[p] <= 1'b0;
              end
            end
            state_q <= final_word ? ST_FINISH : ST_NEXT;
          end
        end
        ST_FINISH: begin
          if (out_free) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase

      if ((state_q == ST_FINISH) && out_free) begin
        slot_q <= !slot_q;
      end
    end
  end

  assign job_ready_o = (state_q == ST_IDLE);
  assign free_o = (state_q == ST_FINISH) && out_free;
  assign free_slot_o = slot_q;

  logic unused;
  assign unused = ^{job_q, div_busy, div_rem[POS_W-1:LANE_W]};

  `GDR_ASSERT_HOLD(wb_hold, wb_valid_o, wb_ready_i, wb_o)
  `GDR_ASSERT_KNOWN(wb_valid_known, wb_valid_o)
  `GDR_ASSERT(
      stream_has_pages,
      (state_q == ST_IDLE) && job_valid_i && (job_i.harq_act != HARQ_NONE) |-> (job_i.touched != '0))
  `GDR_ASSERT(read_in_buffer, rd_valid_o |-> (cursor_q.col >= COL_W'(2)))
  `GDR_ASSERT(
      block_len_tracks,
      (state_q == ST_STREAM) |-> (block_len_q == (BLOCK_SHIFT + 1)'(block_stop - (LANE_W + 1)'(cursor_q.lane))))
  `GDR_ASSERT(fill_in_limit, (state_q == ST_STREAM) |-> (fill_next <= (GEAR_W + 2)'(GEAR_SLOTS)))

endmodule
