`include "gdr_assert.svh"

module gdr_harq_ahead_pick
  import gdr_pkg::*;
#(
    parameter  int unsigned ENTRIES   = 8,
    parameter  int unsigned PER_QUEUE = 4,
    localparam int unsigned ENT_W     = $clog2(ENTRIES)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NUM_QUEUES-1:0] flush_active_i,

    // jobs entering and leaving the scheduler, in ring order per queue
    input logic          accept_valid_i,
    input gdr_harq_req_t accept_i,
    input logic          gone_valid_i,
    input gdr_jid_t      gone_jid_i,

    // an entry is free and the staging order has room
    input logic room_i,

    // unbound entries that leave their queue's count
    input logic               bind_valid_i,
    input logic [QUEUE_W-1:0] bind_queue_i,
    input logic               free_valid_i,
    input logic [QUEUE_W-1:0] free_queue_i,

    // the job picked in the cycle before gets an entry
    output logic          alloc_o,
    output gdr_harq_req_t hint_o,

    output logic [NUM_QUEUES-1:0]          busy_o,
    output logic [NUM_QUEUES-1:0][ENT_W:0] count_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;
  localparam int unsigned WAITING_W = SLOT_W + 1;

  // jobs of each queue not yet picked
  logic [SLOT_W-1:0] next_slot_q[NUM_QUEUES];
  logic [WAITING_W-1:0] waiting_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] resync_q;
  logic [QUEUE_W-1:0] rr_q;
  logic [ENT_W:0] queue_count_q[NUM_QUEUES];
  logic pick_pend_q;
  logic pick_gone_q;
  gdr_jid_t pick_jid_q;

  logic [NUM_QUEUES-1:0] candidate;
  logic [NUM_QUEUES-1:0] after_last;
  logic [NUM_QUEUES-1:0] preferred;
  logic pick;
  logic [QUEUE_W-1:0] pick_queue;
  logic hint_rd_en;
  gdr_jid_t hint_rd_addr;

  // accepted jobs, indexed by job identity
  gdr_ram_1r1w #(
      .WIDTH($bits(gdr_harq_req_t)),
      .DEPTH(JOBS)
  ) u_hints (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (hint_rd_en),
      .rd_addr_i(hint_rd_addr),
      .rd_data_o(hint_o),
      .wr_en_i  (accept_valid_i),
      .wr_addr_i(accept_i.jid),
      .wr_data_i(accept_i)
  );

  // queue choice, round robin after the queue picked last
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      candidate[queue] = (waiting_q[queue] != '0) && (32'(queue_count_q[queue]) < PER_QUEUE)
                       && !flush_active_i[queue];
    end
    after_last = ~((NUM_QUEUES'(2) << rr_q) - 1'b1);
    preferred  = ((candidate & after_last) != '0) ? (candidate & after_last) : candidate;
    pick_queue = '0;
    for (int queue = NUM_QUEUES - 1; queue >= 0; queue--) begin
      if (preferred[queue]) begin
        pick_queue = QUEUE_W'(queue);
      end
    end
  end

  assign pick = (candidate != '0) && !pick_pend_q && room_i;
  assign hint_rd_en = pick;
  assign hint_rd_addr = '{queue: pick_queue, slot: next_slot_q[pick_queue]};

  // the picked job gets an entry unless it left in the meantime
  assign alloc_o = pick_pend_q && hint_o.harq_en && !flush_active_i[pick_jid_q.queue] && !pick_gone_q
                && !(gone_valid_i && (gone_jid_i == pick_jid_q));

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic accept_here;
    logic resync_here;
    logic leave_here;
    logic count_up;
    logic count_bind;
    logic count_free;

    assign accept_here = accept_valid_i && (accept_i.jid.queue == QUEUE_W'(queue));
    // A flush drops descriptors that were never fetched, so the first job after it may skip ring
    // slots. The queue has no waiting job then, and its order restarts at that job's slot.
    assign resync_here = accept_here && resync_q[queue] && !flush_active_i[queue]
                      && (waiting_q[queue] == '0);
    // a job picked now, or leaving before it was picked, moves the queue on
    assign leave_here = (pick && (pick_queue == QUEUE_W'(queue)))
                     || (gone_valid_i && (gone_jid_i.queue == QUEUE_W'(queue))
                         && (waiting_q[queue] != '0) && (gone_jid_i.slot == next_slot_q[queue]));

    assign count_up = alloc_o && (pick_jid_q.queue == QUEUE_W'(queue));
    assign count_bind = bind_valid_i && (bind_queue_i == QUEUE_W'(queue));
    assign count_free = free_valid_i && (free_queue_i == QUEUE_W'(queue));

    assign busy_o[queue] = (waiting_q[queue] != '0) || (queue_count_q[queue] != '0);
    assign count_o[queue] = queue_count_q[queue];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_slot_q[queue] <= '0;
        waiting_q[queue] <= '0;
        queue_count_q[queue] <= '0;
        resync_q[queue] <= 1'b0;
      end else begin
        queue_count_q[queue] <= queue_count_q[queue] + (ENT_W + 1)'(count_up)
                              - (ENT_W + 1)'(count_bind) - (ENT_W + 1)'(count_free);
        if (resync_here) begin
          next_slot_q[queue] <= accept_i.jid.slot;
        end else if (leave_here) begin
          next_slot_q[queue] <= next_slot_q[queue] + 1'b1;
        end
        if (flush_active_i[queue]) begin
          resync_q[queue] <= 1'b1;
        end else if (accept_here) begin
          resync_q[queue] <= 1'b0;
        end
        waiting_q[queue] <= waiting_q[queue] + WAITING_W'(accept_here) - WAITING_W'(leave_here);
      end
    end

    // jobs arrive and leave in ring order
    `GDR_ASSERT(accept_in_order,
                (accept_here && !resync_here)
        |-> (accept_i.jid.slot == SLOT_W'(next_slot_q[queue] + waiting_q[queue])))
    `GDR_ASSERT(resync_not_on_leave, resync_here |-> !leave_here)
    `GDR_ASSERT(waiting_bounded, waiting_q[queue] <= WAITING_W'(RING_SLOTS))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= QUEUE_W'(NUM_QUEUES - 1);
      pick_pend_q <= 1'b0;
      pick_gone_q <= 1'b0;
      pick_jid_q <= '0;
    end else begin
      pick_pend_q <= pick;
      // the picked job may leave in the cycle it is picked
      pick_gone_q <= pick && gone_valid_i && (gone_jid_i == hint_rd_addr);
      if (pick) begin
        rr_q <= pick_queue;
        pick_jid_q <= hint_rd_addr;
      end
    end
  end

  `GDR_ASSERT(hint_matches_pick, pick_pend_q |-> (hint_o.jid == pick_jid_q))

endmodule
