`include "gdr_assert.svh"

module gdr_ldpc_readout
  import gdr_pkg::*;
  import gdr_ldpc_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    // finished jobs
    input  logic                                                    job_valid_i,
    output logic                                                    job_ready_o,
    input  gdr_ldpc_readout_job_t                                   job_i,
    // bank read, hard decisions one cycle later
    output logic                                                    ram_rd_en_o,
    output logic                  [          BANK_W-1:0]            ram_bank_o,
    output logic                  [           COL_W-1:0]            ram_col_o,
    input  logic                  [            ZC_W-1:0]            rotation_i,
    input  logic                  [BANKS_PER_ENGINE-1:0][LANES-1:0] hard_i,
    // hard-decision columns
    output logic                                                    rd_valid_o,
    input  logic                                                    rd_ready_i,
    output logic                  [      OUT_SLOT_W-1:0]            rd_slot_o,
    output logic                  [           COL_W-1:0]            rd_col_o,
    output logic                  [           LANES-1:0]            rd_bits_o,
    output logic                                                    rd_last_o,
    output logic                                                    bank_free_valid_o,
    output logic                  [          BANK_W-1:0]            bank_free_o,
    output logic                                                    busy_o
);

  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned JOB_CNT_W = $clog2(BANKS_PER_ENGINE + 1);

  typedef struct packed {
    logic [OUT_SLOT_W-1:0] slot;
    logic [COL_W-1:0]      col;
    logic                  last;
    logic [LANES-1:0]      bits;
  } out_entry_t;

  // finished-job queue
  gdr_ldpc_readout_job_t queued_job;
  logic queued_valid;
  logic queued_pop;
  logic [JOB_CNT_W-1:0] queued_count;

  gdr_fifo #(
      .WIDTH($bits(gdr_ldpc_readout_job_t)),
      .DEPTH(BANKS_PER_ENGINE)
  ) u_job_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(job_valid_i),
      .push_ready_o(job_ready_o),
      .push_data_i (job_i),
      .pop_valid_o (queued_valid),
      .pop_ready_i (queued_pop),
      .pop_data_o  (queued_job),
      .count_o     (queued_count)
  );

  // column issue with credits for the output queue
  gdr_ldpc_readout_job_t job_q;
  logic active_q;
  logic [COL_W-1:0] col_q;
  logic [OUT_CNT_W-1:0] in_flight_q;
  logic [OUT_CNT_W-1:0] out_count;
  logic issue;
  logic out_push;
  logic out_pop;
  logic out_ready;
  logic finish;

  assign issue = active_q && (col_q < job_q.info_cols) &&
      (32'(in_flight_q) + 32'(out_count) < OUT_DEPTH);
  assign queued_pop = !active_q && queued_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
      active_q <= 1'b0;
      col_q <= '0;
      in_flight_q <= '0;
    end else begin
      if (queued_pop) begin
        job_q <= queued_job;
        active_q <= 1'b1;
        col_q <= '0;
      end else if (finish) begin
        active_q <= 1'b0;
      end else if (issue) begin
        col_q <= col_q + 1'b1;
      end
      case ({
        issue, out_push
      })
        2'b10:   in_flight_q <= in_flight_q + 1'b1;
        2'b01:   in_flight_q <= in_flight_q - 1'b1;
        default: in_flight_q <= in_flight_q;
      endcase
    end
  end

  assign ram_rd_en_o = issue;
  assign ram_bank_o  = job_q.bank;
  assign ram_col_o   = col_q;

  // undo the stored rotation
  logic stage_valid_q;
  logic [ZC_W-1:0] stage_shift_q;
  logic [COL_W-1:0] col_pipe_q[3];
  logic last_pipe_q[3];
  logic [LANES-1:0] rotated;
  logic rotated_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_shift_q  <= (rotation_i == '0) ? '0 : job_q.zc - rotation_i;
    col_pipe_q[0]  <= col_q;
    last_pipe_q[0] <= (32'(col_q) + 1 == 32'(job_q.info_cols));
    for (int stage = 1; stage < 3; stage++) begin
      col_pipe_q[stage]  <= col_pipe_q[stage-1];
      last_pipe_q[stage] <= last_pipe_q[stage-1];
    end
  end

  gdr_circ_shifter #(
      .LANES (LANES),
      .WIDTH (1),
      .STAGES(ROTATOR_STAGES)
  ) u_rotator (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(stage_valid_q),
      .zc_i   (job_q.zc),
      .shift_i(stage_shift_q),
      .data_i (hard_i[job_q.bank]),
      .valid_o(rotated_valid),
      .data_o (rotated)
  );

  // output queue
  out_entry_t out_push_entry;
  out_entry_t out_head;

  assign out_push = rotated_valid;
  assign out_push_entry.slot = job_q.out_slot;
  assign out_push_entry.col = col_pipe_q[ROTATOR_STAGES];
  assign out_push_entry.last = last_pipe_q[ROTATOR_STAGES];
  assign out_push_entry.bits = rotated;

  gdr_fifo #(
      .WIDTH($bits(out_entry_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(out_push),
      .push_ready_o(out_ready),
      .push_data_i (out_push_entry),
      .pop_valid_o (rd_valid_o),
      .pop_ready_i (rd_ready_i),
      .pop_data_o  (out_head),
      .count_o     (out_count)
  );

  assign out_pop = rd_valid_o && rd_ready_i;
  assign finish = out_pop && out_head.last;
  assign rd_slot_o = out_head.slot;
  assign rd_col_o = out_head.col;
  assign rd_bits_o = out_head.bits;
  assign rd_last_o = out_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_free_valid_o <= 1'b0;
      bank_free_o <= '0;
    end else begin
      bank_free_valid_o <= finish;
      bank_free_o <= job_q.bank;
    end
  end

  assign busy_o = active_q || (queued_count != '0);

  `GDR_ASSERT(a_out_no_overflow, out_push |-> out_ready)
  `GDR_ASSERT(a_job_no_overflow, job_valid_i |-> job_ready_o)
  `GDR_ASSERT(a_info_cols_nonzero, queued_pop |-> (queued_job.info_cols != '0))
  `GDR_ASSERT(a_rotation_range, issue |-> (rotation_i < job_q.zc))
  `GDR_ASSERT_HOLD(a_rd_hold, rd_valid_o, rd_ready_i, {rd_slot_o, rd_col_o, rd_last_o, rd_bits_o})

endmodule
