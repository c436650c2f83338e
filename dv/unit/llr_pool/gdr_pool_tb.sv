`include "gdr_assert.svh"

// ingress and pool with a posted-slot table written by the testbench
module gdr_pool_tb
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = POOL_PAGES,
    parameter bit INLINE = 1'b1
) (
    input logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_QUEUES*(POOL_PAGE_W+1)-1:0] share_i,
    input logic [                NUM_QUEUES-1:0] flush_free_i,

    // posted-slot table
    input logic             post_we_i,
    input logic [JID_W-1:0] post_jid_i,
    input logic             post_posted_i,
    input logic [GEN_W-1:0] post_gen_i,

    // input stream (inline build)
    input  logic [    DATA_W-1:0] tdata_i,
    input  logic [    STRB_W-1:0] tkeep_i,
    input  logic [IN_TUSER_W-1:0] tuser_i,
    input  logic                  tlast_i,
    input  logic                  tvalid_i,
    output logic                  tready_o,
    output logic                  ingress_drop_o,

    // direct writes (look-aside build)
    input  logic              wr_valid_i,
    input  logic [ JID_W-1:0] wr_jid_i,
    input  logic [BEAT_W-1:0] wr_data_i,
    input  logic [       5:0] wr_count_i,
    input  logic              wr_last_i,
    input  logic              wr_error_i,
    output logic              wr_ready_o,

    // look-aside prefetch
    input  logic                   fetch_valid_i,
    output logic                   fetch_ready_o,
    input  logic [      JID_W-1:0] fetch_jid_i,
    input  logic [BUS_BEATS_W-1:0] fetch_beats_i,
    output logic                   llr_fetch_valid_o,
    input  logic                   llr_fetch_ready_i,
    output logic [      JID_W-1:0] llr_fetch_jid_o,
    output logic [BUS_BEATS_W-1:0] llr_fetch_beats_o,
    output logic                   llr_fetch_sparse_o,

    output logic                   done_valid_o,
    output logic [      JID_W-1:0] done_jid_o,
    output logic [        E_W-1:0] done_count_o,
    output logic                   done_error_o,
    input  logic                   free_valid_i,
    input  logic [      JID_W-1:0] free_jid_i,
    input  logic [      GEN_W-1:0] free_gen_i,
    input  logic                   rd_req_valid_i,
    output logic                   rd_req_ready_o,
    input  logic [      JID_W-1:0] rd_req_jid_i,
    output logic                   rd_valid_o,
    input  logic                   rd_ready_i,
    output logic [     BEAT_W-1:0] rd_data_o,
    output logic                   rd_last_o,
    output logic                   pool_drop_o,
    output logic [    QUEUE_W-1:0] pool_drop_queue_o,
    output logic [POOL_USED_W-1:0] free_pages_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;

  gdr_queue_cfg_t               queue_cfg     [NUM_QUEUES];
  logic                         posted_q      [      JOBS];
  logic           [  GEN_W-1:0] gen_q         [      JOBS];
  logic           [QUEUE_W-1:0] lookup_queue;
  logic           [ SLOT_W-1:0] lookup_slot;

  logic                         in_valid;
  logic                         in_ready;
  gdr_jid_t                     in_jid;
  logic           [  GEN_W-1:0] in_gen;
  logic           [ BEAT_W-1:0] in_data;
  logic           [        5:0] in_count;
  logic                         in_last;
  logic                         in_error;
  gdr_bus_req_t                 fetch_req;
  gdr_bus_req_t                 llr_fetch_req;
  gdr_jid_t                     done_jid;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cfg[q] = '0;
      queue_cfg[q].enable = 1'b1;
      queue_cfg[q].pool_share = share_i[q*(POOL_PAGE_W+1)+:(POOL_PAGE_W+1)];
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_we_i) begin
      posted_q[post_jid_i] <= post_posted_i;
      gen_q[post_jid_i] <= post_gen_i;
    end
  end

  gdr_stream_ingress u_ingress (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .s_axis_tdata_i      (tdata_i),
      .s_axis_tkeep_i      (tkeep_i),
      .s_axis_tuser_i      (tuser_i),
      .s_axis_tlast_i      (tlast_i),
      .s_axis_tvalid_i     (tvalid_i),
      .s_axis_tready_o     (tready_o),
      .slot_lookup_queue_o (lookup_queue),
      .slot_lookup_slot_o  (lookup_slot),
      .slot_lookup_posted_i(posted_q[{lookup_queue, lookup_slot}]),
      .slot_lookup_gen_i   (gen_q[{lookup_queue, lookup_slot}]),
      .pool_wr_valid_o     (in_valid),
      .pool_wr_ready_i     (in_ready),
      .pool_wr_jid_o       (in_jid),
      .pool_wr_gen_o       (in_gen),
      .pool_wr_data_o      (in_data),
      .pool_wr_count_o     (in_count),
      .pool_wr_last_o      (in_last),
      .pool_wr_error_o     (in_error),
      .drop_o              (ingress_drop_o)
  );

  assign fetch_req.addr  = '0;
  assign fetch_req.beats = fetch_beats_i;
  assign fetch_req.llrs  = '0;
  assign fetch_req.tag   = fetch_jid_i;

  gdr_llr_pool #(
      .PAGE_COUNT(PAGE_COUNT),
      .INLINE    (INLINE)
  ) u_pool (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .queue_cfg_i          (queue_cfg),
      .flush_free_i         (flush_free_i),
      .wr_valid_i           (INLINE ? in_valid : wr_valid_i),
      .wr_ready_o           (in_ready),
      .wr_jid_i             (INLINE ? in_jid : gdr_jid_t'(wr_jid_i)),
      .wr_gen_i             (INLINE ? in_gen : '0),
      .wr_data_i            (INLINE ? in_data : wr_data_i),
      .wr_count_i           (INLINE ? in_count : wr_count_i),
      .wr_last_i            (INLINE ? in_last : wr_last_i),
      .wr_error_i           (INLINE ? in_error : wr_error_i),
      .fetch_req_valid_i    (fetch_valid_i),
      .fetch_req_ready_o    (fetch_ready_o),
      .fetch_req_i          (fetch_req),
      .llr_fetch_req_valid_o(llr_fetch_valid_o),
      .llr_fetch_req_ready_i(llr_fetch_ready_i),
      .llr_fetch_req_o      (llr_fetch_req),
      .done_valid_o         (done_valid_o),
      .done_jid_o           (done_jid),
      .done_count_o         (done_count_o),
      .done_error_o         (done_error_o),
      .free_valid_i         (free_valid_i),
      .free_jid_i           (free_jid_i),
      .free_gen_i           (free_gen_i),
      .rd_req_valid_i       (rd_req_valid_i),
      .rd_req_ready_o       (rd_req_ready_o),
      .rd_req_jid_i         (rd_req_jid_i),
      .rd_valid_o           (rd_valid_o),
      .rd_ready_i           (rd_ready_i),
      .rd_data_o            (rd_data_o),
      .rd_last_o            (rd_last_o),
      .drop_o               (pool_drop_o),
      .drop_queue_o         (pool_drop_queue_o)
  );

  assign wr_ready_o = in_ready;
  assign done_jid_o = done_jid;
  assign llr_fetch_jid_o = llr_fetch_req.tag;
  assign llr_fetch_beats_o = llr_fetch_req.beats;
  assign llr_fetch_sparse_o = llr_fetch_req.addr[0];
  assign free_pages_o = u_pool.free_pages;

endmodule
