`include "gdr_assert.svh"

module gdr_pool_release
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
(
    input logic                  clk_i,
    // sampled by disable iff in the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_QUEUES-1:0] flush_free_i,

    // release from the scheduler
    input logic     free_valid_i,
    input gdr_jid_t free_jid_i,

    // release command of this cycle, and whether its chain holds pages to return
    output logic     cmd_valid_o,
    output logic     cmd_flush_o,
    output gdr_jid_t cmd_jid_o,
    input  logic     cmd_splice_i,

    // record lookup on the copy port, one cycle latency
    output logic                         lookup_take_o,
    output gdr_jid_t                     lookup_jid_o,
    input  logic     [  POOL_PAGE_W-1:0] chain_head_i,
    input  logic     [  POOL_PAGE_W-1:0] chain_tail_i,
    input  logic     [CHAIN_PAGES_W-1:0] chain_pages_i,

    // pages of a released chain
    output logic        splice_valid_o,
    input  logic        splice_take_i,
    output gdr_splice_t splice_o
);

  localparam int unsigned LOOKUP_DEPTH = 4;
  localparam int unsigned LOOKUP_CNT_W = $clog2(LOOKUP_DEPTH + 1);

  logic        [  NUM_QUEUES-1:0] flush_pend_q;
  logic                           walk_q;
  logic        [     QUEUE_W-1:0] walk_queue_q;
  logic        [      SLOT_W-1:0] walk_slot_q;
  logic        [  NUM_QUEUES-1:0] walk_pick;
  logic        [     QUEUE_W-1:0] walk_pick_queue;
  logic                           flush_issue;
  logic                           lookup_push;
  logic                           lookup_push_ready;
  logic                           lookup_valid;
  logic        [LOOKUP_CNT_W-1:0] lookup_count;
  logic                           lookup_take;
  logic                           lookup_busy_q;
  logic        [     QUEUE_W-1:0] lookup_queue_q;
  logic                           splice_valid_q;
  gdr_splice_t                    splice_q;

  // The walk visits every ring slot of one queue before it picks the next queue, and a
  // release from the scheduler goes ahead of it.
  always_comb begin
    walk_pick = '0;
    walk_pick_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (flush_pend_q[q]) begin
        walk_pick_queue = QUEUE_W'(q);
      end
    end
    if (!walk_q && (flush_pend_q != '0)) begin
      walk_pick[walk_pick_queue] = 1'b1;
    end
  end

  assign flush_issue = walk_q && !free_valid_i && (32'(lookup_count) + 2 <= LOOKUP_DEPTH);
  assign cmd_valid_o = free_valid_i || flush_issue;
  assign cmd_flush_o = !free_valid_i;
  assign cmd_jid_o   = free_valid_i ? free_jid_i : gdr_jid_t'({walk_queue_q, walk_slot_q});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q <= '0;
      walk_q <= 1'b0;
      walk_queue_q <= '0;
      walk_slot_q <= '0;
    end else begin
      flush_pend_q <= (flush_pend_q & ~walk_pick) | flush_free_i;
      if (walk_pick != '0) begin
        walk_q <= 1'b1;
        walk_queue_q <= walk_pick_queue;
        walk_slot_q <= '0;
      end else if (flush_issue) begin
        walk_slot_q <= walk_slot_q + 1'b1;
        if (&walk_slot_q) begin
          walk_q <= 1'b0;
        end
      end
    end
  end

  // chains with pages wait here for their record
  assign lookup_push = cmd_valid_o && cmd_splice_i;

  gdr_fifo #(
      .WIDTH(JID_W),
      .DEPTH(LOOKUP_DEPTH)
  ) u_lookup_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(lookup_push),
      .push_ready_o(lookup_push_ready),
      .push_data_i (cmd_jid_o),
      .pop_valid_o (lookup_valid),
      .pop_ready_i (lookup_take),
      .pop_data_o  (lookup_jid_o),
      .count_o     (lookup_count)
  );

  assign lookup_take   = lookup_valid && !lookup_busy_q && !splice_valid_q;
  assign lookup_take_o = lookup_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_busy_q <= 1'b0;
      lookup_queue_q <= '0;
      splice_valid_q <= 1'b0;
      splice_q <= '0;
    end else begin
      lookup_busy_q <= lookup_take;
      if (lookup_take) begin
        lookup_queue_q <= lookup_jid_o.queue;
      end
      if (lookup_busy_q && (chain_pages_i != '0)) begin
        splice_valid_q <= 1'b1;
        splice_q.head <= chain_head_i;
        splice_q.tail <= chain_tail_i;
        splice_q.pages <= chain_pages_i;
        splice_q.queue_id <= lookup_queue_q;
      end else if (splice_take_i) begin
        splice_valid_q <= 1'b0;
      end
    end
  end

  assign splice_valid_o = splice_valid_q;
  assign splice_o = splice_q;

  `GDR_ASSERT(lookup_never_overflows, lookup_push |-> lookup_push_ready)
  `GDR_ASSERT(walk_one_queue, flush_issue |-> walk_q)
  `GDR_ASSERT(splice_take_valid, splice_take_i |-> splice_valid_q)
  `GDR_ASSERT_HOLD(splice_hold, splice_valid_o, splice_take_i, splice_o)
  `GDR_ASSERT_KNOWN(cmd_valid_known, cmd_valid_o)

endmodule
