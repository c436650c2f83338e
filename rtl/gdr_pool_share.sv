`include "gdr_assert.svh"

module gdr_pool_share
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
#(
    parameter bit INLINE = 1'b0
) (
    input logic           clk_i,
    // sampled by disable iff in the hold assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdr_queue_cfg_t queue_cfg_i[NUM_QUEUES],

    // pages taken by the beat of queue beat_queue_i, and pages leaving its reservation
    // (the page taken, or at the last beat the whole rest)
    input logic [      QUEUE_W-1:0] beat_queue_i,
    input logic                     alloc_i,
    input logic [CHAIN_PAGES_W-1:0] resv_used_i,

    // pages returned to the free list
    input logic                     splice_valid_i,
    input logic [      QUEUE_W-1:0] splice_queue_i,
    input logic [CHAIN_PAGES_W-1:0] splice_pages_i,

    // reserved pages of the job of the next beat, one cycle after the read
    input  logic                         resv_rd_en_i,
    input  gdr_jid_t                     resv_rd_jid_i,
    output logic     [CHAIN_PAGES_W-1:0] resv_rd_pages_o,

    // room left in each queue's share (inline build)
    output logic [ NUM_QUEUES-1:0] room_o,
    output logic [POOL_USED_W-1:0] used_o[NUM_QUEUES],

    // look-aside prefetch forwarded against the share
    input  logic         fetch_req_valid_i,
    output logic         fetch_req_ready_o,
    input  gdr_bus_req_t fetch_req_i,
    input  logic         fetch_chain_free_i,
    output logic         fetch_take_o,
    output logic         llr_fetch_req_valid_o,
    input  logic         llr_fetch_req_ready_i,
    output gdr_bus_req_t llr_fetch_req_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;

  logic         [  POOL_USED_W-1:0] used_q      [NUM_QUEUES];
  logic         [  POOL_USED_W-1:0] resv_q      [NUM_QUEUES];
  logic         [CHAIN_PAGES_W-1:0] fetch_pages;
  logic         [      QUEUE_W-1:0] fetch_queue;
  logic                             fetch_take;
  logic                             lf_valid_q;
  logic         [   NUM_QUEUES-1:0] idle;
  gdr_bus_req_t                     lf_q;

  assign fetch_queue = fetch_req_i.tag[JID_W-1-:QUEUE_W];
  assign fetch_pages = CHAIN_PAGES_W'((32'(fetch_req_i.beats) + POOL_PAGE_BEATS - 1)
                                      >> PAGE_OFFSET_W);

  if (!INLINE) begin : g_forward
    logic [NUM_QUEUES-1:0] fits;
    logic                  share_ok;

    gdr_ram_1r1w #(
        .WIDTH(CHAIN_PAGES_W),
        .DEPTH(JOBS)
    ) u_resv_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (resv_rd_en_i),
        .rd_addr_i(resv_rd_jid_i),
        .rd_data_o(resv_rd_pages_o),
        .wr_en_i  (fetch_take),
        .wr_addr_i(fetch_req_i.tag),
        .wr_data_i(fetch_pages)
    );

    // a job is forwarded only when all of its pages fit in what is left of the share
    // Every queue is checked in parallel and the tag only selects the result, which keeps the
    // queue decode off the adders.
    always_comb begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        fits[q] = (32'(used_q[q]) + 32'(resv_q[q]) + 32'(fetch_pages))
                  <= 32'(queue_cfg_i[q].pool_share);
      end
    end

    assign share_ok = fits[fetch_queue];
    assign fetch_req_ready_o = fetch_chain_free_i && share_ok
                               && (!lf_valid_q || llr_fetch_req_ready_i);
  end else begin : g_no_forward
    assign resv_rd_pages_o   = '0;
    assign fetch_req_ready_o = 1'b0;

    logic unused_resv;
    assign unused_resv = ^{resv_rd_en_i, resv_rd_jid_i, fetch_chain_free_i};
  end

  assign fetch_take   = fetch_req_valid_i && fetch_req_ready_o;
  assign fetch_take_o = fetch_take;

  // queues with no page in use and none reserved
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      idle[q] = (used_q[q] == '0) && (resv_q[q] == '0);
    end
  end

  // The request address is 32-byte aligned, so its bit 0 carries the sparse mark to the LLR
  // fetch. The mark is set for a queue that has no other job in the pool or in fetch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lf_valid_q <= 1'b0;
      lf_q <= '0;
    end else begin
      if (fetch_take) begin
        lf_valid_q <= 1'b1;
        lf_q <= fetch_req_i;
        lf_q.addr[0] <= idle[fetch_queue];
      end else if (llr_fetch_req_ready_i) begin
        lf_valid_q <= 1'b0;
      end
    end
  end

  assign llr_fetch_req_valid_o = lf_valid_q;
  assign llr_fetch_req_o = lf_q;

  // pages in use and reserved per queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        used_q[q] <= '0;
        resv_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [POOL_USED_W-1:0] used_add;
        logic [POOL_USED_W-1:0] used_sub;
        logic [POOL_USED_W-1:0] resv_sub;
        logic [POOL_USED_W-1:0] resv_kept;
        logic                   beat_here;
        beat_here = (beat_queue_i == QUEUE_W'(q));
        used_add = (alloc_i && beat_here) ? POOL_USED_W'(1) : '0;
        used_sub = (splice_valid_i && (splice_queue_i == QUEUE_W'(q))) ?
            POOL_USED_W'(splice_pages_i) : '0;
        resv_sub = '0;
        if (!INLINE && beat_here) begin
          resv_sub = POOL_USED_W'(resv_used_i);
        end
        used_q[q] <= used_q[q] + used_add - used_sub;

        // the forwarded request only selects between two sums formed in parallel
        resv_kept = resv_q[q] - resv_sub;
        if (fetch_take && (fetch_queue == QUEUE_W'(q))) begin
          resv_q[q] <= resv_kept + POOL_USED_W'(fetch_pages);
        end else begin
          resv_q[q] <= resv_kept;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      room_o[q] = used_q[q] < POOL_USED_W'(queue_cfg_i[q].pool_share);
      used_o[q] = used_q[q];
    end
  end

`ifndef SYNTHESIS
  logic [NUM_QUEUES-1:0] used_underflow;
  logic [NUM_QUEUES-1:0] resv_underflow;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      used_underflow[q] = splice_valid_i && (splice_queue_i == QUEUE_W'(q))
                          && (used_q[q] < POOL_USED_W'(splice_pages_i));
      resv_underflow[q] = !INLINE && (beat_queue_i == QUEUE_W'(q))
                          && (resv_q[q] < POOL_USED_W'(resv_used_i));
    end
  end

  `GDR_ASSERT(used_never_negative, used_underflow == '0)
  `GDR_ASSERT(resv_never_negative, resv_underflow == '0)
`endif

  `GDR_ASSERT(alloc_within_share, (alloc_i && INLINE) |-> room_o[beat_queue_i])
  `GDR_ASSERT(fetch_to_free_chain, fetch_take |-> fetch_chain_free_i)
  `GDR_ASSERT(fetch_aligned, fetch_req_valid_i |-> (fetch_req_i.addr[4:0] == '0))
  `GDR_ASSERT_HOLD(fetch_hold, llr_fetch_req_valid_o, llr_fetch_req_ready_i, llr_fetch_req_o)

endmodule
