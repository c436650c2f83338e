`include "gdr_assert.svh"

module gdr_rate_recovery
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input  logic                                clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             [  NUM_QUEUES-1:0] flush_active_i,
    input  logic                                dispatch_valid_i,
    output logic                                dispatch_ready_o,
    input  gdr_dispatch_t                       dispatch_i,
    output logic                                pool_rd_req_valid_o,
    input  logic                                pool_rd_req_ready_i,
    output gdr_jid_t                            pool_rd_req_jid_o,
    input  logic                                pool_rd_valid_i,
    output logic                                pool_rd_ready_o,
    input  logic             [      BEAT_W-1:0] pool_rd_data_i,
    input  logic                                pool_rd_last_i,
    input  logic                                pf_hdr_valid_i,
    output logic                                pf_hdr_ready_o,
    input  gdr_harq_pf_hdr_t                    pf_hdr_i,
    input  logic                                pf_data_valid_i,
    output logic                                pf_data_ready_o,
    input  logic             [      DATA_W-1:0] pf_data_i,
    output logic                                wb_valid_o,
    input  logic                                wb_ready_i,
    output gdr_harq_wb_t                        wb_o,
    output logic                                load_valid_o       [NUM_ENGINES],
    output logic             [      BANK_W-1:0] load_bank_o        [NUM_ENGINES],
    output logic             [       COL_W-1:0] load_col_o         [NUM_ENGINES],
    output logic                                load_zero_o        [NUM_ENGINES],
    output logic             [LANES*POST_W-1:0] load_data_o        [NUM_ENGINES],
    output logic                                loaded_valid_o,
    output logic             [    ENGINE_W-1:0] loaded_engine_o,
    output logic             [      BANK_W-1:0] loaded_bank_o,
    output gdr_eng_job_t                        loaded_job_o
);

  typedef enum logic [2:0] {
    A_IDLE,
    A_REQ,
    A_RUN,
    A_DRAIN,
    A_PUSH
  } a_state_e;

  // job setup
  logic setup_valid;
  logic setup_ready;
  gdr_rr_job_t setup_job;
  gdr_rr_rows_t setup_rows;

  gdr_rr_setup u_setup (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_i      (dispatch_i),
      .job_valid_o     (setup_valid),
      .job_ready_i     (setup_ready),
      .job_o           (setup_job),
      .rows_o          (setup_rows)
  );

  // phase a sequencing
  a_state_e a_state_q;
  gdr_rr_job_t a_job_q;
  logic a_half_q;
  logic [1:0] half_busy_q;
  logic a_start;
  logic geom_ready;
  logic a2b_push_ready;
  logic position_done;
  logic stage_idle;
  logic [1:0] stage_clear;
  gdr_rr_pf_geom_t geom;

  assign a_start = (a_state_q == A_IDLE) && setup_valid && !half_busy_q[a_half_q] && geom_ready;
  assign setup_ready = a_start;
  assign stage_clear = a_start ? (2'b01 << a_half_q) : 2'b00;

  always_comb begin
    geom.jid = setup_job.jid;
    geom.zc = setup_job.zc;
    geom.nb = setup_job.nb;
    geom.ncb = setup_job.ncb;
    geom.ncb_col = setup_job.ncb_col;
    geom.ncb_lane = setup_job.ncb_lane;
  end

  logic half_free;
  logic b_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_state_q <= A_IDLE;
      a_job_q <= '0;
      a_half_q <= 1'b0;
      half_busy_q <= '0;
    end else begin
      unique case (a_state_q)
        A_IDLE: begin
          if (a_start) begin
            a_job_q   <= setup_job;
            a_state_q <= A_REQ;
          end
        end
        A_REQ: begin
          if (pool_rd_req_ready_i) begin
            a_state_q <= A_RUN;
          end
        end
        A_RUN: begin
          if (position_done) begin
            a_state_q <= A_DRAIN;
          end
        end
        A_DRAIN: begin
          if (stage_idle) begin
            a_state_q <= A_PUSH;
          end
        end
        A_PUSH: begin
          if (a2b_push_ready) begin
            a_half_q  <= !a_half_q;
            a_state_q <= A_IDLE;
          end
        end
        default: a_state_q <= A_IDLE;
      endcase

      for (int unsigned h = 0; h < 2; h++) begin
        if (a_start && (a_half_q == 1'(h))) begin
          half_busy_q[h] <= 1'b1;
        end else if (half_free && (b_slot == 1'(h))) begin
          half_busy_q[h] <= 1'b0;
        end
      end
    end
  end

  assign pool_rd_req_valid_o = (a_state_q == A_REQ);
  assign pool_rd_req_jid_o   = a_job_q.jid;

  // phase a datapath: transpose, placement, accumulation
  logic beat_ready;
  logic seg_valid;
  logic seg_ready;
  logic [ROW_W-1:0] seg_row;
  logic [SEG_CNT_W-1:0] seg_count;
  logic seg_last;
  logic [BEAT_LLRS-1:0][LLR_W-1:0] seg_data;

  assign pool_rd_ready_o = (a_state_q == A_RUN) && beat_ready;

  gdr_rr_deinterleave u_deinterleave (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (a_start),
      .qm_i        (setup_job.qm),
      .symbols_i   (setup_job.symbols),
      .beat_valid_i(pool_rd_valid_i && (a_state_q == A_RUN)),
      .beat_ready_o(beat_ready),
      .beat_data_i (pool_rd_data_i),
      .beat_last_i (pool_rd_last_i),
      .seg_valid_o (seg_valid),
      .seg_ready_i (seg_ready),
      .seg_row_o   (seg_row),
      .seg_count_o (seg_count),
      .seg_last_o  (seg_last),
      .seg_data_o  (seg_data)
  );

  logic [STAGE_BANKS-1:0] op_valid;
  logic [STAGE_BANKS-1:0][WORD_W-3:0] op_addr;
  logic [STAGE_BANKS-1:0][COL_W-1:0] op_col;
  logic [STAGE_BANKS-1:0][BLOCK_LANES-1:0][LLR_W-1:0] op_data;

  gdr_rr_position u_position (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (a_start),
      .job_i      (a_job_q),
      .rows_i     (setup_rows),
      .seg_valid_i(seg_valid),
      .seg_ready_o(seg_ready),
      .seg_row_i  (seg_row),
      .seg_count_i(seg_count),
      .seg_last_i (seg_last),
      .seg_data_i (seg_data),
      .op_valid_o (op_valid),
      .op_addr_o  (op_addr),
      .op_col_o   (op_col),
      .op_data_o  (op_data),
      .done_o     (position_done)
  );

  // staging buffer
  logic b_rd_valid;
  logic [WORD_W-1:0] b_rd_word;
  logic b_rd_second;
  logic [1:0][BLOCK_LANES-1:0][ACC_W-1:0] stage_data;
  logic [1:0][MAX_COLS-1:0] col_written;

  gdr_rr_stage #(
      .LANES(LANES)
  ) u_stage (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (stage_clear),
      .a_half_i     (a_half_q),
      .op_valid_i   (op_valid),
      .op_addr_i    (op_addr),
      .op_col_i     (op_col),
      .op_data_i    (op_data),
      .a_idle_o     (stage_idle),
      .b_rd_valid_i (b_rd_valid),
      .b_half_i     (b_slot),
      .b_word_i     (b_rd_word),
      .b_second_i   (b_rd_second),
      .b_data_o     (stage_data),
      .col_written_o(col_written)
  );

  // jobs waiting for phase b, then for the write-back
  logic a2b_valid;
  logic a2b_ready;
  gdr_rr_job_t a2b_job;
  logic [1:0] a2b_count;

  gdr_fifo #(
      .WIDTH($bits(gdr_rr_job_t)),
      .DEPTH(2)
  ) u_a2b_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(a_state_q == A_PUSH),
      .push_ready_o(a2b_push_ready),
      .push_data_i (a_job_q),
      .pop_valid_o (a2b_valid),
      .pop_ready_i (a2b_ready),
      .pop_data_o  (a2b_job),
      .count_o     (a2b_count)
  );

  // prefetch buffer
  logic [1:0] converted;
  logic b_start;
  logic slot_free;
  logic slot_free_id;
  logic [1:0][BLOCK_LANES-1:0][LLR_W-1:0] stored_data;
  logic [1:0] b_wr_valid;
  logic [WORD_W-1:0] b_wr_word;
  logic [COL_W-1:0] b_wr_col;
  logic [1:0][BLOCK_LANES-1:0][LLR_W-1:0] b_wr_data;
  logic [1:0][MAX_COLS-1:0] col_stored;
  logic w_stream;
  logic w_rd_valid;
  logic w_slot;
  logic [WORD_W-1:0] w_rd_word;
  logic [BLOCK_LANES-1:0][LLR_W-1:0] w_rd_data;

  gdr_rr_harq_buf #(
      .LANES(LANES)
  ) u_harq_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pf_hdr_valid_i (pf_hdr_valid_i),
      .pf_hdr_ready_o (pf_hdr_ready_o),
      .pf_hdr_i       (pf_hdr_i),
      .pf_data_valid_i(pf_data_valid_i),
      .pf_data_ready_o(pf_data_ready_o),
      .pf_data_i      (pf_data_i),
      .geom_valid_i   (a_start),
      .geom_ready_o   (geom_ready),
      .geom_i         (geom),
      .converted_o    (converted),
      .b_take_i       (b_start),
      .b_slot_i       (b_slot),
      .free_i         (slot_free),
      .free_slot_i    (slot_free_id),
      .b_rd_valid_i   (b_rd_valid),
      .b_rd_word_i    (b_rd_word),
      .b_rd_second_i  (b_rd_second),
      .b_rd_data_o    (stored_data),
      .b_wr_valid_i   (b_wr_valid),
      .b_wr_word_i    (b_wr_word),
      .b_wr_col_i     (b_wr_col),
      .b_wr_data_i    (b_wr_data),
      .col_stored_o   (col_stored),
      .w_stream_i     (w_stream),
      .w_rd_valid_i   (w_rd_valid),
      .w_slot_i       (w_slot),
      .w_rd_word_i    (w_rd_word),
      .w_rd_data_o    (w_rd_data)
  );

  // active columns from the prefetched written pages; the reservation's view can
  // miss pages that an earlier job of the process was still writing back
  gdr_rr_job_t b_job;
  logic [COL_W-1:0] stored_high_cols;

  always_comb begin
    stored_high_cols = '0;
    for (int unsigned col = 0; col < MAX_COLS; col++) begin
      if (col_stored[b_slot][col]) begin
        stored_high_cols = COL_W'(col + 1);
      end
    end
    b_job = a2b_job;
    if ((a2b_job.harq_act == HARQ_COMBINE) && (stored_high_cols > a2b_job.cols)) begin
      b_job.cols = stored_high_cols;
    end
  end

  // phase b
  logic b_job_valid;
  logic b_job_ready;
  logic b2w_push_valid;
  logic b2w_push_ready;
  gdr_rr_job_t b2w_push_job;

  assign b_job_valid = a2b_valid && converted[b_slot];
  assign b_start = b_job_valid && b_job_ready;
  assign a2b_ready = b_start;

  gdr_rr_combine #(
      .LANES(LANES)
  ) u_combine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (b_job_valid),
      .job_ready_o    (b_job_ready),
      .job_i          (b_job),
      .slot_o         (b_slot),
      .rd_valid_o     (b_rd_valid),
      .rd_word_o      (b_rd_word),
      .rd_second_o    (b_rd_second),
      .stage_data_i   (stage_data),
      .col_written_i  (col_written),
      .stored_data_i  (stored_data),
      .col_stored_i   (col_stored),
      .wr_valid_o     (b_wr_valid),
      .wr_word_o      (b_wr_word),
      .wr_col_o       (b_wr_col),
      .wr_data_o      (b_wr_data),
      .half_free_o    (half_free),
      .load_valid_o   (load_valid_o),
      .load_bank_o    (load_bank_o),
      .load_col_o     (load_col_o),
      .load_zero_o    (load_zero_o),
      .load_data_o    (load_data_o),
      .loaded_valid_o (loaded_valid_o),
      .loaded_engine_o(loaded_engine_o),
      .loaded_bank_o  (loaded_bank_o),
      .loaded_job_o   (loaded_job_o),
      .out_valid_o    (b2w_push_valid),
      .out_ready_i    (b2w_push_ready),
      .out_job_o      (b2w_push_job)
  );

  logic b2w_valid;
  logic b2w_ready;
  gdr_rr_job_t b2w_job;
  logic [1:0] b2w_count;

  gdr_fifo #(
      .WIDTH($bits(gdr_rr_job_t)),
      .DEPTH(2)
  ) u_b2w_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b2w_push_valid),
      .push_ready_o(b2w_push_ready),
      .push_data_i (b2w_push_job),
      .pop_valid_o (b2w_valid),
      .pop_ready_i (b2w_ready),
      .pop_data_o  (b2w_job),
      .count_o     (b2w_count)
  );

  // write-back
  gdr_rr_writeback u_writeback (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_active_i(flush_active_i),
      .job_valid_i   (b2w_valid),
      .job_ready_o   (b2w_ready),
      .job_i         (b2w_job),
      .rd_stream_o   (w_stream),
      .rd_valid_o    (w_rd_valid),
      .rd_slot_o     (w_slot),
      .rd_word_o     (w_rd_word),
      .rd_data_i     (w_rd_data),
      .wb_valid_o    (wb_valid_o),
      .wb_ready_i    (wb_ready_i),
      .wb_o          (wb_o),
      .free_o        (slot_free),
      .free_slot_o   (slot_free_id)
  );

  logic unused;
  assign unused = ^{a2b_count, b2w_count};

  `GDR_ASSERT(zc_within_lanes, dispatch_valid_i |-> (32'(dispatch_i.job.zc) <= LANES))
  `GDR_ASSERT_KNOWN(dispatch_ready_known, dispatch_ready_o)
  `GDR_ASSERT_KNOWN(pool_req_known, pool_rd_req_valid_o)
  `GDR_ASSERT_KNOWN(pool_ready_known, pool_rd_ready_o)
  `GDR_ASSERT_HOLD(pool_req_hold, pool_rd_req_valid_o, pool_rd_req_ready_i, pool_rd_req_jid_o)
  `GDR_ASSERT(pool_beats_in_job, pool_rd_valid_i |-> (a_state_q inside {A_REQ, A_RUN}))
  `GDR_ASSERT(half_free_owned, half_free |-> half_busy_q[b_slot])
  `GDR_ASSERT(start_on_free_half, a_start |-> !half_busy_q[a_half_q])
  `GDR_COVER(phases_overlap, (a_state_q == A_RUN) && b_rd_valid)
  `GDR_COVER(writeback_overlaps_load, wb_valid_o && b_rd_valid)

endmodule
