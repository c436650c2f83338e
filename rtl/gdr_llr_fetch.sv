`include "gdr_assert.svh"

module gdr_llr_fetch
  import gdr_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  gdr_bus_req_t req_i,

    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output gdr_bus_req_t rd_req_o,
    input  logic         rd_data_valid_i,
    output logic         rd_data_ready_o,
    input  gdr_rd_data_t rd_data_i,

    output logic                  pool_wr_valid_o,
    input  logic                  pool_wr_ready_i,
    output gdr_jid_t              pool_wr_jid_o,
    output logic     [ GEN_W-1:0] pool_wr_gen_o,
    output logic     [BEAT_W-1:0] pool_wr_data_o,
    output logic     [       5:0] pool_wr_count_o,
    output logic                  pool_wr_last_o,
    output logic                  pool_wr_error_o
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned LLR_SHIFT = $clog2(BEAT_LLRS);
  localparam int unsigned JOB_DEPTH = AXI_OUTSTANDING;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned MAX_REQ_BEATS = 4096;
  localparam logic signed [IN_LLR_W-1:0] IN_MAX = IN_LLR_W'(LLR_MAX);
  localparam logic signed [IN_LLR_W-1:0] IN_MIN = -IN_MAX;

  typedef struct packed {
    gdr_jid_t           jid;
    logic [BEAT_W-1:0]  data;
    logic [COUNT_W-1:0] count;
    logic               last;
    logic               error;
  } pool_beat_t;

  // 8-bit host llr to the 6-bit channel format
  function automatic logic [LLR_W-1:0] saturate(input logic signed [IN_LLR_W-1:0] llr);
    if (llr > IN_MAX) begin
      return IN_MAX[LLR_W-1:0];
    end else if (llr < IN_MIN) begin
      return IN_MIN[LLR_W-1:0];
    end
    return llr[LLR_W-1:0];
  endfunction

  logic live_q;
  logic tail_push_ready;
  logic [COUNT_W-1:0] tail_in;
  logic tail_valid;
  logic [COUNT_W-1:0] tail_count;
  logic req_fire;
  logic data_fire;
  logic out_push_ready;
  pool_beat_t beat_in;
  pool_beat_t beat_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // requests pass straight to the read client, and the final beat count of each waits for its data
  assign rd_req_valid_o = live_q && req_valid_i && tail_push_ready;
  assign req_ready_o = live_q && rd_req_ready_i && tail_push_ready;
  assign rd_req_o = req_i;
  assign req_fire = req_valid_i && req_ready_o;
  assign tail_in = (req_i.llrs[LLR_SHIFT-1:0] == '0) ? COUNT_W'(BEAT_LLRS)
                                                       : COUNT_W'(req_i.llrs[LLR_SHIFT-1:0]);

  gdr_fifo #(
      .WIDTH(COUNT_W),
      .DEPTH(JOB_DEPTH)
  ) u_tail (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(req_fire),
      .push_ready_o(tail_push_ready),
      .push_data_i (tail_in),
      .pop_valid_o (tail_valid),
      .pop_ready_i (data_fire && rd_data_i.last),
      .pop_data_o  (tail_count),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // saturate each beat on its way to the pool
  always_comb begin
    beat_in.jid   = gdr_jid_t'(rd_data_i.tag);
    beat_in.last  = rd_data_i.last;
    beat_in.error = rd_data_i.error;
    beat_in.count = rd_data_i.last ? tail_count : COUNT_W'(BEAT_LLRS);
    for (int i = 0; i < BEAT_LLRS; i++) begin
      beat_in.data[i*LLR_W+:LLR_W] = saturate(rd_data_i.data[i*IN_LLR_W+:IN_LLR_W]);
    end
  end

  assign rd_data_ready_o = live_q && out_push_ready;
  assign data_fire = rd_data_valid_i && rd_data_ready_o;

  gdr_fifo #(
      .WIDTH($bits(pool_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(data_fire),
      .push_ready_o(out_push_ready),
      .push_data_i (beat_in),
      .pop_valid_o (pool_wr_valid_o),
      .pop_ready_i (pool_wr_ready_i),
      .pop_data_o  (beat_out),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pool_wr_jid_o   = beat_out.jid;
  assign pool_wr_gen_o   = '0;
  assign pool_wr_data_o  = beat_out.data;
  assign pool_wr_count_o = beat_out.count;
  assign pool_wr_last_o  = beat_out.last;
  assign pool_wr_error_o = beat_out.error;

  `GDR_ASSERT_HOLD(req_hold, req_valid_i, req_ready_o, req_i)
  `GDR_ASSERT_HOLD(rd_req_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `GDR_ASSERT_HOLD(pool_hold, pool_wr_valid_o, pool_wr_ready_i, beat_out)
  `GDR_ASSERT(req_beats_legal,
              req_valid_i |-> ((req_i.beats != '0) && (32'(req_i.beats) <= MAX_REQ_BEATS)))
  `GDR_ASSERT(req_beats_match_llrs,
              req_valid_i |-> ((32'(req_i.llrs) + BEAT_LLRS - 1) >> LLR_SHIFT) == 32'(req_i.beats))
  `GDR_ASSERT(data_expected, rd_data_valid_i |-> tail_valid)
  `GDR_ASSERT_KNOWN(rd_req_valid_known, rd_req_valid_o)
  `GDR_ASSERT_KNOWN(pool_valid_known, pool_wr_valid_o)

endmodule
