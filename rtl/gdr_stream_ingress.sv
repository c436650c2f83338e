`include "gdr_assert.svh"

module gdr_stream_ingress
  import gdr_pkg::*;
#(
    // cycles from slot_lookup_queue_o to slot_lookup_posted_i (0 or 1)
    parameter int unsigned LOOKUP_LATENCY = 0
) (
    input logic clk_i,
    // also tready, which must be high in the first cycle after release
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic [    DATA_W-1:0] s_axis_tdata_i,
    input  logic [    STRB_W-1:0] s_axis_tkeep_i,
    input  logic [IN_TUSER_W-1:0] s_axis_tuser_i,
    input  logic                  s_axis_tlast_i,
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,

    output logic [QUEUE_W-1:0] slot_lookup_queue_o,
    output logic [ SLOT_W-1:0] slot_lookup_slot_o,
    input  logic               slot_lookup_posted_i,
    input  logic [  GEN_W-1:0] slot_lookup_gen_i,

    output logic                  pool_wr_valid_o,
    input  logic                  pool_wr_ready_i,
    output gdr_jid_t              pool_wr_jid_o,
    output logic     [ GEN_W-1:0] pool_wr_gen_o,
    output logic     [BEAT_W-1:0] pool_wr_data_o,
    output logic     [       5:0] pool_wr_count_o,
    output logic                  pool_wr_last_o,
    output logic                  pool_wr_error_o,

    output logic drop_o
);

  localparam int unsigned STAGES = LOOKUP_LATENCY + 1;
  localparam int unsigned COUNT_W = 6;

  logic                  take;
  logic [    STAGES-1:0] valid_q;
  logic [    DATA_W-1:0] data_q  [STAGES];
  logic [    STRB_W-1:0] keep_q  [STAGES];
  logic [IN_TUSER_W-1:0] user_q  [STAGES];
  logic                  last_q  [STAGES];

  logic [IN_TUSER_W-1:0] user;
  logic [    STRB_W-1:0] keep;
  logic [     GEN_W-1:0] gen;
  logic                  keep_ok;
  logic                  pass;
  logic [   COUNT_W-1:0] count;
  logic [    BEAT_W-1:0] llrs;

  // tready follows the released reset, so a beat in the first cycle after release is taken
  assign s_axis_tready_o = rst_ni;
  assign take = s_axis_tvalid_i && rst_ni;

  // beat delay matching the lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= STAGES'({valid_q, take});
    end
  end

  always_ff @(posedge clk_i) begin
    data_q[0] <= s_axis_tdata_i;
    keep_q[0] <= s_axis_tkeep_i;
    user_q[0] <= s_axis_tuser_i;
    last_q[0] <= s_axis_tlast_i;
    for (int stage = 1; stage < STAGES; stage++) begin
      data_q[stage] <= data_q[stage-1];
      keep_q[stage] <= keep_q[stage-1];
      user_q[stage] <= user_q[stage-1];
      last_q[stage] <= last_q[stage-1];
    end
  end

  // slot lookup from the first registered copy
  assign slot_lookup_queue_o = user_q[0][IN_TUSER_QUEUE_LSB+:QUEUE_W];
  assign slot_lookup_slot_o = user_q[0][IN_TUSER_SLOT_LSB+:SLOT_W];

  // beat checks
  assign user = user_q[STAGES-1];
  assign keep = keep_q[STAGES-1];
  assign gen = user[IN_TUSER_GEN_LSB+:GEN_W];
  assign keep_ok = (keep != '0) && ((keep & (keep + 1'b1)) == '0);
  assign pass = valid_q[STAGES-1] && keep_ok && slot_lookup_posted_i && (slot_lookup_gen_i == gen);

  always_comb begin
    count = '0;
    for (int lane = 0; lane < STRB_W; lane++) begin
      count = count + COUNT_W'(keep[lane]);
    end
  end

  // saturate to the channel range and clear unused lanes
  always_comb begin
    for (int lane = 0; lane < BEAT_LLRS; lane++) begin
      logic signed [IN_LLR_W-1:0] value;
      value = data_q[STAGES-1][lane*IN_LLR_W+:IN_LLR_W];
      if (!keep[lane]) begin
        llrs[lane*LLR_W+:LLR_W] = '0;
      end else if (value > IN_LLR_W'(LLR_MAX)) begin
        llrs[lane*LLR_W+:LLR_W] = LLR_W'(LLR_MAX);
      end else if (value < -IN_LLR_W'(LLR_MAX)) begin
        llrs[lane*LLR_W+:LLR_W] = LLR_W'(-LLR_MAX);
      end else begin
        llrs[lane*LLR_W+:LLR_W] = value[LLR_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pool_wr_valid_o <= 1'b0;
      pool_wr_jid_o <= '0;
      pool_wr_gen_o <= '0;
      pool_wr_count_o <= '0;
      pool_wr_last_o <= 1'b0;
      drop_o <= 1'b0;
    end else begin
      pool_wr_valid_o <= pass;
      drop_o <= valid_q[STAGES-1] && !pass;
      if (pass) begin
        pool_wr_jid_o.queue <= user[IN_TUSER_QUEUE_LSB+:QUEUE_W];
        pool_wr_jid_o.slot <= user[IN_TUSER_SLOT_LSB+:SLOT_W];
        pool_wr_gen_o <= gen;
        pool_wr_count_o <= count;
        pool_wr_last_o <= last_q[STAGES-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass) begin
      pool_wr_data_o <= llrs;
    end
  end

  assign pool_wr_error_o = 1'b0;

  // reserved tuser bits
  logic unused_user;
  assign unused_user = ^user[IN_TUSER_W-1:IN_TUSER_GEN_LSB+GEN_W];

  `GDR_ASSERT(lookup_latency_supported, LOOKUP_LATENCY <= 1)
  `GDR_ASSERT(pool_always_ready, pool_wr_valid_o |-> pool_wr_ready_i)
  `GDR_ASSERT(count_in_range,
              pool_wr_valid_o |-> ((pool_wr_count_o != '0) && (pool_wr_count_o <= 6'(BEAT_LLRS))))
  `GDR_ASSERT_KNOWN(tready_known, s_axis_tready_o)
  `GDR_ASSERT_KNOWN(valid_known, pool_wr_valid_o)
  `GDR_ASSERT_KNOWN(drop_known, drop_o)

endmodule
