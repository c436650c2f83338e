`include "gdr_assert.svh"

module gdr_rr_combine
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic job_valid_i,
    output logic job_ready_o,
    input gdr_rr_job_t job_i,
    output logic slot_o,
    output logic rd_valid_o,
    output logic [WORD_W-1:0] rd_word_o,
    output logic rd_second_o,
    input logic [1:0][BLOCK_LANES-1:0][ACC_W-1:0] stage_data_i,
    input logic [1:0][MAX_COLS-1:0] col_written_i,
    input logic [1:0][BLOCK_LANES-1:0][LLR_W-1:0] stored_data_i,
    input logic [1:0][MAX_COLS-1:0] col_stored_i,
    output logic [1:0] wr_valid_o,
    output logic [WORD_W-1:0] wr_word_o,
    output logic [COL_W-1:0] wr_col_o,
    output logic [1:0][BLOCK_LANES-1:0][LLR_W-1:0] wr_data_o,
    output logic half_free_o,
    output logic load_valid_o[NUM_ENGINES],
    output logic [BANK_W-1:0] load_bank_o[NUM_ENGINES],
    output logic [COL_W-1:0] load_col_o[NUM_ENGINES],
    output logic load_zero_o[NUM_ENGINES],
    output logic [LANES*POST_W-1:0] load_data_o[NUM_ENGINES],
    output logic loaded_valid_o,
    output logic [ENGINE_W-1:0] loaded_engine_o,
    output logic [BANK_W-1:0] loaded_bank_o,
    output gdr_eng_job_t loaded_job_o,
    output logic out_valid_o,
    input logic out_ready_i,
    output gdr_rr_job_t out_job_o
);

  localparam int unsigned PAIR_LANES = 2 * BLOCK_LANES;
  localparam int unsigned PAIRS = (LANES + PAIR_LANES - 1) / PAIR_LANES;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN,
    ST_LOADED,
    ST_HANDOFF
  } state_e;

  state_e state_q;
  gdr_rr_job_t job_q;
  logic slot_q;
  logic [COL_W-1:0] col_q;
  logic [WORD_W-1:0] col_word_q;
  logic [NB_W-1:0] block_q;
  logic [LANES-1:0] zc_mask_q;
  logic [LANES-1:0] fill_mask_q;

  // column walk: zero flag or pairs of blocks
  logic step;
  logic step_zero;
  logic step_second;
  logic step_last;
  logic need_read;
  logic filler_col;

  assign filler_col = job_q.has_filler && (col_q >= job_q.fill_col) && (col_q < job_q.kb);
  assign need_read = (col_q >= COL_W'(2))
                     && (col_written_i[slot_q][col_q] || col_stored_i[slot_q][col_q] || filler_col);
  assign step = (state_q == ST_RUN);
  assign step_zero = !need_read;
  assign step_second = (NB_W'(block_q + 1'b1) < job_q.nb);
  assign step_last = step_zero || (NB_W'(block_q + 2'd2) >= job_q.nb);

  assign rd_valid_o = step && !step_zero;
  assign rd_word_o = col_word_q + WORD_W'(block_q);
  assign rd_second_o = step_second;
  assign slot_o = slot_q;
  assign job_ready_o = (state_q == ST_IDLE);

  // read stage
  logic r_valid_q;
  logic r_zero_q;
  logic r_last_q;
  logic r_second_q;
  logic [COL_W-1:0] r_col_q;
  logic [NB_W-1:0] r_block_q;
  logic [WORD_W-1:0] r_word_q;

  // combine stage
  logic e_valid_q;
  logic e_zero_q;
  logic [COL_W-1:0] e_col_q;
  logic [LANES-1:0][POST_W-1:0] column_q;

  function automatic logic [LLR_W-1:0] sat6_acc(input logic [ACC_W-1:0] value);
    logic [LLR_W-1:0] result;
    if ($signed(value) > $signed(ACC_W'(LLR_MAX))) begin
      result = LLR_W'(LLR_MAX);
    end else if ($signed(value) < -$signed(ACC_W'(LLR_MAX))) begin
      result = LLR_W'(-LLR_MAX);
    end else begin
      result = value[LLR_W-1:0];
    end
    return result;
  endfunction

  function automatic logic [LLR_W-1:0] sat6_sum(input logic [LLR_W-1:0] a,
                                                input logic [LLR_W-1:0] b);
    logic [  LLR_W:0] total;
    logic [LLR_W-1:0] result;
    total = {a[LLR_W-1], a} + {b[LLR_W-1], b};
    if ($signed(total) > $signed((LLR_W + 1)'(LLR_MAX))) begin
      result = LLR_W'(LLR_MAX);
    end else if ($signed(total) < -$signed((LLR_W + 1)'(LLR_MAX))) begin
      result = LLR_W'(-LLR_MAX);
    end else begin
      result = total[LLR_W-1:0];
    end
    return result;
  endfunction

  logic [1:0][BLOCK_LANES-1:0][LLR_W-1:0] combined;
  logic [1:0][BLOCK_LANES-1:0][POST_W-1:0] posterior;
  logic col_is_fill;
  logic col_all_fill;

  assign col_is_fill  = job_q.has_filler && (r_col_q == job_q.fill_col);
  assign col_all_fill = job_q.has_filler && (r_col_q > job_q.fill_col) && (r_col_q < job_q.kb);

  always_comb begin
    for (int unsigned j = 0; j < 2; j++) begin
      for (int unsigned x = 0; x < BLOCK_LANES; x++) begin
        logic [LLR_W-1:0] value;
        logic filler;
        int unsigned lane;
        lane   = 0;
        filler = col_all_fill;
        for (int unsigned p = 0; p < PAIRS; p++) begin
          if (r_block_q == NB_W'(2 * p)) begin
            lane = PAIR_LANES * p + BLOCK_LANES * j + x;
          end
        end
        if (lane < LANES) begin
          filler = col_all_fill || (col_is_fill && fill_mask_q[lane]);
        end
        value = sat6_sum(sat6_acc(stage_data_i[j][x]), stored_data_i[j][x]);
        combined[j][x] = filler ? '0 : value;
        posterior[j][x] = filler ? POST_W'(POST_MAX) : {{(POST_W - LLR_W) {value[LLR_W-1]}}, value};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_zero_q <= 1'b0;
      r_last_q <= 1'b0;
      r_second_q <= 1'b0;
      r_col_q <= '0;
      r_block_q <= '0;
      r_word_q <= '0;
      e_valid_q <= 1'b0;
      e_zero_q <= 1'b0;
      e_col_q <= '0;
    end else begin
      r_valid_q <= step;
      r_zero_q <= step_zero;
      r_last_q <= step_last;
      r_second_q <= step_second;
      r_col_q <= col_q;
      r_block_q <= block_q;
      r_word_q <= rd_word_o;
      e_valid_q <= r_valid_q && r_last_q;
      e_zero_q <= r_zero_q;
      e_col_q <= r_col_q;
    end
  end

  // column assembly, two blocks at a time
  always_ff @(posedge clk_i) begin
    if (r_valid_q && !r_zero_q) begin
      for (int unsigned p = 0; p < PAIRS; p++) begin
        if (r_block_q == NB_W'(2 * p)) begin
          for (int unsigned j = 0; j < 2; j++) begin
            for (int unsigned x = 0; x < BLOCK_LANES; x++) begin
              if (PAIR_LANES * p + BLOCK_LANES * j + x < LANES) begin
                column_q[PAIR_LANES*p+BLOCK_LANES*j+x] <= posterior[j][x];
              end
            end
          end
        end
      end
    end
  end

  // combined values go back to the prefetch slot for the write-back
  logic [1:0] wr_valid_q;
  logic [WORD_W-1:0] wr_word_q;
  logic [COL_W-1:0] wr_col_q;
  logic [1:0][BLOCK_LANES-1:0][LLR_W-1:0] wr_data_q;
  logic keep_combined;

  assign keep_combined = (job_q.harq_act != HARQ_NONE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= '0;
      wr_word_q  <= '0;
      wr_col_q   <= '0;
    end else begin
      wr_valid_q[0] <= r_valid_q && !r_zero_q && keep_combined;
      wr_valid_q[1] <= r_valid_q && !r_zero_q && keep_combined && r_second_q;
      wr_word_q <= r_word_q;
      wr_col_q <= r_col_q;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_data_q <= combined;
  end

  assign wr_valid_o = wr_valid_q;
  assign wr_word_o  = wr_word_q;
  assign wr_col_o   = wr_col_q;
  assign wr_data_o  = wr_data_q;

  // engine load
  logic [LANES*POST_W-1:0] load_data;

  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      load_data[l*POST_W+:POST_W] = (zc_mask_q[l] && !e_zero_q) ? column_q[l] : '0;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      load_valid_o[e] = e_valid_q && (job_q.engine == ENGINE_W'(e));
      load_bank_o[e]  = job_q.bank;
      load_col_o[e]   = e_col_q;
      load_zero_o[e]  = e_zero_q;
      load_data_o[e]  = load_data;
    end
  end

  // sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      job_q <= '0;
      slot_q <= 1'b0;
      col_q <= '0;
      col_word_q <= '0;
      block_q <= '0;
      zc_mask_q <= '0;
      fill_mask_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (job_valid_i) begin
            job_q <= job_i;
            col_q <= '0;
            col_word_q <= '0;
            block_q <= '0;
            for (int unsigned l = 0; l < LANES; l++) begin
              zc_mask_q[l]   <= (LANE_W'(l) < LANE_W'(job_i.zc));
              fill_mask_q[l] <= (LANE_W'(l) >= job_i.fill_lane);
            end
            state_q <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (step_last) begin
            block_q <= '0;
            col_q   <= col_q + 1'b1;
            if (col_q >= COL_W'(2)) begin
              col_word_q <= col_word_q + WORD_W'(job_q.nb);
            end
            if (col_q + 1'b1 == job_q.cols) begin
              state_q <= ST_DRAIN;
            end
          end else begin
            block_q <= block_q + 2'd2;
          end
        end
        ST_DRAIN: begin
          if (!r_valid_q && !e_valid_q) begin
            state_q <= ST_LOADED;
          end
        end
        ST_LOADED: begin
          state_q <= ST_HANDOFF;
        end
        ST_HANDOFF: begin
          if (out_ready_i) begin
            slot_q  <= !slot_q;
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign half_free_o = (state_q == ST_LOADED);
  assign loaded_valid_o = (state_q == ST_LOADED);
  assign loaded_engine_o = job_q.engine;
  assign loaded_bank_o = job_q.bank;
  assign out_valid_o = (state_q == ST_HANDOFF);
  assign out_job_o = job_q;

  always_comb begin
    loaded_job_o = '0;
    loaded_job_o.jid = job_q.jid;
    loaded_job_o.bg = job_q.bg;
    loaded_job_o.ils = job_q.ils;
    loaded_job_o.zc = job_q.zc;
    loaded_job_o.layers = LAYER_W'(job_q.cols - job_q.kb);
    loaded_job_o.cols = job_q.cols;
    loaded_job_o.iter_limit = job_q.iter_limit;
    loaded_job_o.et_en = job_q.et_en;
    loaded_job_o.info_cols = job_q.info_cols;
    loaded_job_o.out_slot = job_q.out_slot;
  end

  `GDR_ASSERT(
      cols_in_graph,
      (state_q == ST_RUN) |-> (job_q.cols <= ((job_q.bg == BG1) ? COL_W'(BG1_COLS) : COL_W'(BG2_COLS))))
  `GDR_ASSERT(column_in_buffer, rd_valid_o |-> (col_q <= job_q.ncb_col))
  `GDR_ASSERT_KNOWN(loaded_known, loaded_valid_o)
  `GDR_ASSERT_KNOWN(load_known, e_valid_q)
  `GDR_ASSERT_HOLD(out_hold, out_valid_o, out_ready_i, out_job_o)

endmodule
