`include "gdr_assert.svh"

module gdr_job_parser_back
  import gdr_pkg::*;
(
    input  logic                 clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                 advance_o,
    input  logic                 valid_i,
    input  gdr_job_t             job_i,
    input  logic     [NCB_W-1:0] highest_i,
    output logic                 job_valid_o,
    input  logic                 job_ready_i,
    output gdr_job_t             job_o
);

  // pipeline stages
  localparam int unsigned COL_BITS = 7;
  localparam int unsigned ST_SPAN = 1;
  localparam int unsigned ST_COL = ST_SPAN + COL_BITS;
  localparam int unsigned STAGES = ST_COL + 4;

  localparam int unsigned DIV_W = 21;

  typedef struct packed {
    gdr_job_t            job;
    logic [DIV_W-1:0]    remainder;
    logic [COL_BITS-1:0] quotient;
    logic [EDGE_W-1:0]   circulants;
    logic [EDGE_W:0]     iter_cycles;
  } ctx_t;

  ctx_t              ctx_q   [STAGES];
  ctx_t              ctx_d   [STAGES];
  logic [STAGES-1:0] valid_q;

  assign advance_o = !valid_q[STAGES-1] || job_ready_i;

  // column division setup
  always_comb begin
    ctx_d[0] = '0;
    ctx_d[0].job = job_i;
    ctx_d[0].remainder = DIV_W'(highest_i);
  end

  // highest column floor(highest / Zc), one restoring step per stage
  for (genvar step = 0; step < COL_BITS; step++) begin : g_col_div
    localparam int unsigned BIT = COL_BITS - 1 - step;
    always_comb begin
      logic [DIV_W-1:0] trial;
      ctx_d[ST_SPAN+step] = ctx_q[ST_SPAN+step-1];
      trial = DIV_W'(ctx_q[ST_SPAN+step-1].job.zc) << BIT;
      if (ctx_q[ST_SPAN+step-1].remainder >= trial) begin
        ctx_d[ST_SPAN+step].remainder = ctx_q[ST_SPAN+step-1].remainder - trial;
        ctx_d[ST_SPAN+step].quotient[BIT] = 1'b1;
      end
    end
  end

  // active columns of this transmission
  always_comb begin
    logic [COL_W:0] cols;
    logic [COL_W:0] core;

    ctx_d[ST_COL] = ctx_q[ST_COL-1];
    cols = {1'b0, ctx_q[ST_COL-1].quotient} + (COL_W + 1)'(3);
    core = (ctx_q[ST_COL-1].job.bg == BG1) ? (COL_W + 1)'(BG1_KB + 4) : (COL_W + 1)'(BG2_KB + 4);
    if (cols < core) begin
      cols = core;
    end
    if (cols > (COL_W + 1)'(MAX_COLS)) begin
      cols = (COL_W + 1)'(MAX_COLS);
    end
    ctx_d[ST_COL].job.tx_cols = COL_W'(cols);
  end

  // circulants of the active layers
  always_comb begin
    logic [LAYER_W-1:0] layers;
    logic [LAYER_W-1:0] rows;

    ctx_d[ST_COL+1] = ctx_q[ST_COL];
    if (ctx_q[ST_COL].job.bg == BG1) begin
      layers = LAYER_W'(ctx_q[ST_COL].job.tx_cols - COL_W'(BG1_KB));
      rows   = LAYER_W'(BG1_ROWS);
    end else begin
      layers = LAYER_W'(ctx_q[ST_COL].job.tx_cols - COL_W'(BG2_KB));
      rows   = LAYER_W'(BG2_ROWS);
    end
    if (layers > rows) begin
      layers = rows;
    end
    ctx_d[ST_COL+1].circulants = gdr_bg_pkg::gdr_circulants(ctx_q[ST_COL].job.bg, layers);
  end

  // cycles per iteration, ceil(circulants * 148 / 128)
  always_comb begin
    logic [EDGE_W+8:0] scaled;

    ctx_d[ST_COL+2] = ctx_q[ST_COL+1];
    scaled = (EDGE_W + 9)'(ctx_q[ST_COL+1].circulants) * (EDGE_W + 9)'(148) + (EDGE_W + 9)'(127);
    ctx_d[ST_COL+2].iter_cycles = (EDGE_W + 1)'(scaled >> 7);
  end

  // scheduler charges
  always_comb begin
    ctx_d[ST_COL+3] = ctx_q[ST_COL+2];
    ctx_d[ST_COL+3].job.estimate = CYCLE_W'(ctx_q[ST_COL+2].job.iter_limit) *
        CYCLE_W'(ctx_q[ST_COL+2].iter_cycles);
    ctx_d[ST_COL+3].job.fe_estimate = CYCLE_W'(ctx_q[ST_COL+2].job.beats) +
        CYCLE_W'(ctx_q[ST_COL+2].job.tx_cols);
  end

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance_o) begin
      valid_q <= {valid_q[STAGES-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_o) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        ctx_q[stage] <= ctx_d[stage];
      end
    end
  end

  // parsed job
  // intermediate fields of the context end here
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_t last;
    /* verilator lint_on UNUSEDSIGNAL */
    last  = ctx_q[STAGES-1];
    job_o = last.job;
  end

  assign job_valid_o = valid_q[STAGES-1];

  `GDR_ASSERT_HOLD(job_hold, job_valid_o, job_ready_i, job_o)
  `GDR_ASSERT_KNOWN(job_valid_known, job_valid_o)
  `GDR_ASSERT_KNOWN(valid_known, valid_i)
  `GDR_ASSERT(job_status_known, job_valid_o |-> !$isunknown(job_o.status))
  `GDR_COVER(stalled_job, job_valid_o && !job_ready_i)

endmodule
