`include "gdr_assert.svh"

module gdr_rr_setup
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
(
    input  logic          clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          dispatch_valid_i,
    output logic          dispatch_ready_o,
    input  gdr_dispatch_t dispatch_i,
    output logic          job_valid_o,
    input  logic          job_ready_i,
    output gdr_rr_job_t   job_o,
    output gdr_rr_rows_t  rows_o
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DIV_SYMBOLS,
    ST_DIV_MOD,
    ST_ROWS,
    ST_DIV_ZC,
    ST_OUT
  } state_e;

  // dividers by zc: one per row, then filler start, buffer end and highest position
  localparam int unsigned ZDIVS = ROWS_MAX + 3;
  localparam int unsigned ZDIV_FILL = ROWS_MAX;
  localparam int unsigned ZDIV_NCB = ROWS_MAX + 1;
  localparam int unsigned ZDIV_HIGH = ROWS_MAX + 2;

  state_e state_d, state_q;
  // stored_cols of the record is not used: the prefetch header gives the exact written pages
  /* verilator lint_off UNUSEDSIGNAL */
  gdr_dispatch_t rec_q;
  /* verilator lint_on UNUSEDSIGNAL */
  gdr_job_t job;
  logic [NCB_W-1:0] span_q;
  logic [NCB_W-1:0] fill_end_q;
  logic [NCB_W-1:0] t0_q;
  logic [E_W-1:0] symbols_q;
  logic [NCB_W-1:0] step_q;
  logic [NCB_W-1:0] row_t_q;
  logic [ROW_W:0] row_q;
  logic [ROWS_MAX-1:0][POS_W-1:0] row_pos_q;
  logic [POS_W-1:0] highest_q;
  logic [MAX_CB_PAGES-1:0] touched_q;
  logic [COL_W-1:0] kb;

  // symbols per row and its residue modulo the transmitted span
  logic sym_start;
  logic sym_done;
  logic [E_W-1:0] sym_quot;
  logic [E_W-1:0] sym_rem;
  logic sym_busy;
  logic mod_start;
  logic mod_done;
  logic [5:0] mod_quot;
  logic [E_W-1:0] mod_rem;
  logic mod_busy;

  logic zdiv_start;
  logic [ZDIVS-1:0][POS_W-1:0] zdiv_dividend;
  logic [ZDIVS-1:0] zdiv_done;
  logic [ZDIVS-1:0] zdiv_busy;
  logic [ZDIVS-1:0][COL_W-1:0] zdiv_quot;
  logic [ZDIVS-1:0][POS_W-1:0] zdiv_rem;

  assign job = rec_q.job;
  assign kb  = (job.bg == BG1) ? COL_W'(BG1_KB) : COL_W'(BG2_KB);

  gdr_rr_divider #(
      .DIVIDEND_W(E_W),
      .DIVISOR_W (4),
      .QUOT_W    (E_W)
  ) u_div_symbols (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (sym_start),
      .dividend_i (dispatch_i.job.e),
      .divisor_i  (dispatch_i.job.qm),
      .busy_o     (sym_busy),
      .done_o     (sym_done),
      .quotient_o (sym_quot),
      .remainder_o(sym_rem)
  );

  // at most 32 copies per position, so the quotient fits six bits
  gdr_rr_divider #(
      .DIVIDEND_W(E_W),
      .DIVISOR_W (NCB_W),
      .QUOT_W    (6)
  ) u_div_mod (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (mod_start),
      .dividend_i (sym_quot),
      .divisor_i  (span_q),
      .busy_o     (mod_busy),
      .done_o     (mod_done),
      .quotient_o (mod_quot),
      .remainder_o(mod_rem)
  );

  for (genvar i = 0; i < ZDIVS; i++) begin : g_zdiv
    gdr_rr_divider #(
        .DIVIDEND_W(POS_W),
        .DIVISOR_W (ZC_W),
        .QUOT_W    (COL_W)
    ) u_div_zc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (zdiv_start),
        .dividend_i (zdiv_dividend[i]),
        .divisor_i  (job.zc),
        .busy_o     (zdiv_busy[i]),
        .done_o     (zdiv_done[i]),
        .quotient_o (zdiv_quot[i]),
        .remainder_o(zdiv_rem[i])
    );
  end

  for (genvar i = 0; i < ROWS_MAX; i++) begin : g_row_dividend
    assign zdiv_dividend[i] = (32'(i) < 32'(job.qm)) ? row_pos_q[i] + POS_W'({job.zc, 1'b0}) : '0;
  end
  assign zdiv_dividend[ZDIV_FILL] = POS_W'(job.kprime);
  assign zdiv_dividend[ZDIV_NCB]  = POS_W'(job.ncb) + POS_W'({job.zc, 1'b0});
  assign zdiv_dividend[ZDIV_HIGH] = highest_q + POS_W'({job.zc, 1'b0});

  // transmitted index to circular-buffer position
  function automatic logic [POS_W-1:0] tx_to_pos(input logic [NCB_W-1:0] t,
                                                 input logic [NCB_W-1:0] fill_start,
                                                 input logic [K_W-1:0] fill_count);
    return (t < fill_start) ? POS_W'(t) : POS_W'(t) + POS_W'(fill_count);
  endfunction

  // reach of this transmission
  logic [E_W:0] end_sum;
  logic all_reached;
  logic wraps;
  logic [NCB_W-1:0] t_end;
  logic [POS_W-1:0] pos_start;
  logic [POS_W-1:0] pos_end;
  logic [POS_W-1:0] pos_last;
  logic [PAGE_W-1:0] page_start;
  logic [PAGE_W-1:0] page_end;
  logic [PAGE_W-1:0] page_last;
  logic [MAX_CB_PAGES-1:0] touched;
  logic all_reached_q;
  logic wraps_q;
  logic [NCB_W-1:0] t_end_q;
  logic [POS_W-1:0] pos_start_q;
  logic [POS_W-1:0] pos_end_q;
  logic [MAX_CB_PAGES-1:0] touched_next_q;

  always_comb begin
    end_sum = (E_W + 1)'(t0_q) + (E_W + 1)'(job.e) - 1'b1;
    all_reached = (job.e >= E_W'(span_q));
    wraps = !all_reached && (end_sum >= (E_W + 1)'(span_q));
    t_end = wraps ? NCB_W'(end_sum - (E_W + 1)'(span_q)) : NCB_W'(end_sum);
    pos_start = tx_to_pos(t0_q, job.filler_start, job.filler);
    pos_end = tx_to_pos(t_end_q, job.filler_start, job.filler);
    pos_last = POS_W'(job.ncb) - 1'b1;
    page_start = gdr_rr_page(pos_start_q);
    page_end = gdr_rr_page(pos_end_q);
    page_last = gdr_rr_page(pos_last);
    for (int unsigned p = 0; p < MAX_CB_PAGES; p++) begin
      if (all_reached_q) begin
        touched[p] = (PAGE_W'(p) <= page_last);
      end else if (wraps_q) begin
        touched[p] = ((PAGE_W'(p) >= page_start) && (PAGE_W'(p) <= page_last))
                     || (PAGE_W'(p) <= page_end);
      end else begin
        touched[p] = (PAGE_W'(p) >= page_start) && (PAGE_W'(p) <= page_end);
      end
    end
  end

  // derived job context
  gdr_rr_job_t job_ctx;
  gdr_rr_rows_t rows;
  logic [NB_W-1:0] nb;
  logic [COL_W-1:0] high_cols;
  logic [COL_W-1:0] tx_cols;
  logic [COL_W-1:0] core_cols;

  assign nb = NB_W'((ZC_W + 1)'(job.zc) + (ZC_W + 1)'(BLOCK_LANES - 1) >> BLOCK_SHIFT);

  always_comb begin
    core_cols = kb + COL_W'(CORE_PARITY_COLS);
    high_cols = zdiv_quot[ZDIV_HIGH] + 1'b1;
    tx_cols = (high_cols > core_cols) ? high_cols : core_cols;

    job_ctx = '0;
    job_ctx.jid = job.jid;
    job_ctx.bg = job.bg;
    job_ctx.zc = job.zc;
    job_ctx.ils = job.ils;
    job_ctx.qm = job.qm;
    job_ctx.e = job.e;
    job_ctx.symbols = symbols_q;
    job_ctx.ncb = job.ncb;
    job_ctx.iter_limit = job.iter_limit;
    job_ctx.et_en = job.et_en;
    job_ctx.engine = rec_q.engine;
    job_ctx.bank = rec_q.bank;
    job_ctx.out_slot = rec_q.out_slot;
    job_ctx.harq_act = rec_q.harq_act;
    job_ctx.nb = nb;
    job_ctx.kb = kb;
    job_ctx.has_filler = (job.filler != '0);
    job_ctx.fill_col = zdiv_quot[ZDIV_FILL];
    job_ctx.fill_lane = LANE_W'(zdiv_rem[ZDIV_FILL]);
    job_ctx.ncb_col = zdiv_quot[ZDIV_NCB];
    job_ctx.ncb_lane = LANE_W'(zdiv_rem[ZDIV_NCB]);
    job_ctx.kb_word = gdr_rr_col_word(kb, nb);
    job_ctx.touched = touched_q;
    // written pages widen this in phase b, from the prefetch header
    job_ctx.cols = tx_cols;
    job_ctx.info_cols = zdiv_quot[ZDIV_FILL] + COL_W'(zdiv_rem[ZDIV_FILL] != '0);

    for (int unsigned i = 0; i < ROWS_MAX; i++) begin
      rows[i].col  = zdiv_quot[i];
      rows[i].lane = LANE_W'(zdiv_rem[i]);
      rows[i].word = gdr_rr_col_word(zdiv_quot[i], nb) + WORD_W'(zdiv_rem[i] >> BLOCK_SHIFT);
    end
  end

  // sequencing
  logic [NCB_W:0] row_next;

  assign row_next   = (NCB_W + 1)'(row_t_q) + (NCB_W + 1)'(step_q);
  assign sym_start  = (state_q == ST_IDLE) && dispatch_valid_i;
  assign mod_start  = (state_q == ST_DIV_SYMBOLS) && sym_done;
  assign zdiv_start = (state_q == ST_ROWS) && (row_q == (ROW_W + 1)'(job.qm));

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE: begin
        if (dispatch_valid_i) begin
          state_d = ST_DIV_SYMBOLS;
        end
      end
      ST_DIV_SYMBOLS: begin
        if (sym_done) begin
          state_d = ST_DIV_MOD;
        end
      end
      ST_DIV_MOD: begin
        if (mod_done) begin
          state_d = ST_ROWS;
        end
      end
      ST_ROWS: begin
        if (zdiv_start) begin
          state_d = ST_DIV_ZC;
        end
      end
      ST_DIV_ZC: begin
        if (zdiv_done[0]) begin
          state_d = ST_OUT;
        end
      end
      ST_OUT: begin
        if (job_ready_i) begin
          state_d = ST_IDLE;
        end
      end
      default: state_d = ST_IDLE;
    endcase
  end

  // The reach takes three register stages on its way to mod_done, which comes at least six
  // cycles after t0_q settles, so the stages cost no time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      all_reached_q <= 1'b0;
      wraps_q <= 1'b0;
      t_end_q <= '0;
      pos_start_q <= '0;
      pos_end_q <= '0;
      touched_next_q <= '0;
    end else begin
      all_reached_q <= all_reached;
      wraps_q <= wraps;
      t_end_q <= t_end;
      pos_start_q <= pos_start;
      pos_end_q <= pos_end;
      touched_next_q <= touched;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      rec_q <= '0;
      span_q <= '0;
      fill_end_q <= '0;
      t0_q <= '0;
      symbols_q <= '0;
      step_q <= '0;
      row_t_q <= '0;
      row_q <= '0;
      row_pos_q <= '0;
      highest_q <= '0;
      touched_q <= '0;
    end else begin
      state_q <= state_d;

      if (sym_start) begin
        rec_q <= dispatch_i;
        span_q <= dispatch_i.job.ncb - NCB_W'(dispatch_i.job.filler);
        fill_end_q <= dispatch_i.job.filler_start + NCB_W'(dispatch_i.job.filler);
      end

      // first transmitted index: k0 inside the filler span starts at its end
      if (state_q == ST_DIV_SYMBOLS) begin
        if (job.k0 < job.filler_start) begin
          t0_q <= job.k0;
        end else if (job.k0 < fill_end_q) begin
          t0_q <= job.filler_start;
        end else begin
          t0_q <= job.k0 - NCB_W'(job.filler);
        end
      end

      if (sym_done) begin
        symbols_q <= sym_quot;
      end

      if (mod_done) begin
        step_q <= NCB_W'(mod_rem);
        row_t_q <= t0_q;
        row_q <= '0;
        highest_q <= (all_reached_q || wraps_q) ? pos_last : pos_end_q;
        touched_q <= touched_next_q;
      end

      // row starts, one per cycle
      if ((state_q == ST_ROWS) && !zdiv_start) begin
        row_pos_q[ROW_W'(row_q)] <= tx_to_pos(row_t_q, job.filler_start, job.filler);
        row_t_q <= (row_next >= (NCB_W + 1)'(span_q)) ? NCB_W'(row_next - (NCB_W + 1)'(span_q))
                                                      : NCB_W'(row_next);
        row_q <= row_q + 1'b1;
      end
    end
  end

  assign dispatch_ready_o = (state_q == ST_IDLE);
  assign job_valid_o = (state_q == ST_OUT);
  assign job_o = job_ctx;
  assign rows_o = rows;

  logic unused;
  assign unused = ^{job, sym_rem, mod_quot, mod_rem[E_W-1:NCB_W], sym_busy, mod_busy, zdiv_busy, zdiv_done[ZDIVS-1:1]};

  `GDR_ASSERT_KNOWN(job_valid_known, job_valid_o)
  `GDR_ASSERT_HOLD(job_hold, job_valid_o, job_ready_i, job_o)
  `GDR_ASSERT(qm_legal, sym_start |-> (dispatch_i.job.qm inside {4'd1, 4'd2, 4'd4, 4'd6, 4'd8}))
  `GDR_ASSERT(e_multiple_of_qm, sym_done |-> (sym_rem == '0))
  `GDR_ASSERT(
      repeats_bounded,
      sym_start |-> (32'(dispatch_i.job.e) <= MAX_REPEATS * 32'(dispatch_i.job.ncb - NCB_W'(dispatch_i.job.filler))))
  `GDR_ASSERT(filler_below_page, sym_start |-> (32'(dispatch_i.job.filler) < HARQ_PAGE_LLRS))
  `GDR_ASSERT(zc_fits_lanes, sym_start |-> (dispatch_i.job.zc >= ZC_W'(2)))
  `GDR_ASSERT(tx_cols_agree, job_valid_o |-> (tx_cols == job.tx_cols))

endmodule
