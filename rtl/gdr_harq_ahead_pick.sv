`include "gdr_assert.svh"

module gdr_harq_ahead_pick
  import gdr_pkg::*;
  import gdr_sched_pkg::DEFICIT_W;
#(
    parameter  int unsigned ENTRIES   = 8,
    parameter  int unsigned PER_QUEUE = 4,
    localparam int unsigned ENT_W     = $clog2(ENTRIES)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NUM_QUEUES-1:0] flush_active_i,

    // engine deficits of the scheduler
    input logic signed [DEFICIT_W-1:0] deficit_i[NUM_QUEUES],

    // jobs entering and leaving the scheduler, in ring order per queue
    input logic                        accept_valid_i,
    input gdr_harq_req_t               accept_i,
    input logic          [CYCLE_W-1:0] accept_estimate_i,
    input logic                        gone_valid_i,
    input gdr_jid_t                    gone_jid_i,
    input logic          [CYCLE_W-1:0] gone_estimate_i,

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

    output logic [NUM_QUEUES-1:0][ENT_W:0] count_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;
  localparam int unsigned WAITING_W = SLOT_W + 1;
  localparam int unsigned HINT_W = $bits(gdr_harq_req_t) + CYCLE_W;
  localparam int unsigned PICKED_W = CYCLE_W + SLOT_W + 1;
  localparam int unsigned KEY_W = DEFICIT_W + 1;
  localparam int unsigned GROUPS = NUM_QUEUES / 4;
  localparam int unsigned SETTLE = 4;
  localparam int unsigned SETTLE_W = $clog2(SETTLE + 1);

  typedef struct packed {
    logic                    valid;
    logic signed [KEY_W-1:0] key;
    logic                    after_last;
    logic [QUEUE_W-1:0]      queue_id;
  } rank_t;

  // jobs of each queue not yet picked
  logic [SLOT_W-1:0] next_slot_q[NUM_QUEUES];
  logic [WAITING_W-1:0] waiting_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] resync_q;
  logic [QUEUE_W-1:0] rr_q;
  logic [ENT_W:0] queue_count_q[NUM_QUEUES];
  logic pick_pend_q;
  logic pick_gone_q;
  gdr_jid_t pick_jid_q;

  // estimates of picked jobs still in the scheduler, and the ranking pipeline
  logic [PICKED_W-1:0] picked_q[NUM_QUEUES];
  rank_t rank_q[NUM_QUEUES];
  rank_t group_q[GROUPS];
  rank_t best;
  logic best_valid_q;
  logic [QUEUE_W-1:0] best_queue_q;
  logic [SETTLE_W-1:0] settle_q;

  logic signed [KEY_W-1:0] key[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] candidate;
  logic [NUM_QUEUES-1:0] after_last;
  logic pick;
  logic [QUEUE_W-1:0] pick_queue;
  logic hint_rd_en;
  gdr_jid_t hint_rd_addr;
  logic [CYCLE_W-1:0] hint_estimate;

  // b ranks above a: a larger value, then the round-robin turn, then the lower queue
  function automatic rank_t better(input rank_t a, input rank_t b);
    logic take_b;
    take_b = b.valid && (!a.valid || ($signed(b.key) > $signed(a.key)) ||
                         ((b.key == a.key) && b.after_last && !a.after_last));
    return take_b ? b : a;
  endfunction

  // accepted jobs with their estimates, indexed by job identity
  gdr_ram_1r1w #(
      .WIDTH(HINT_W),
      .DEPTH(JOBS)
  ) u_hints (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (hint_rd_en),
      .rd_addr_i(hint_rd_addr),
      .rd_data_o({hint_o, hint_estimate}),
      .wr_en_i  (accept_valid_i),
      .wr_addr_i(accept_i.jid),
      .wr_data_i({accept_i, accept_estimate_i})
  );

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      key[queue] = KEY_W'(deficit_i[queue]) - KEY_W'(picked_q[queue]);
      candidate[queue] = (waiting_q[queue] != '0) && (32'(queue_count_q[queue]) < PER_QUEUE)
                       && !flush_active_i[queue];
    end
    after_last = ~((NUM_QUEUES'(2) << rr_q) - 1'b1);
  end

  assign best = better(better(group_q[0], group_q[1]), better(group_q[2], group_q[3]));

  // ranking in three register stages: values, groups of four, then the best group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        rank_q[queue] <= '0;
      end
      for (int group = 0; group < GROUPS; group++) begin
        group_q[group] <= '0;
      end
      best_valid_q <= 1'b0;
      best_queue_q <= '0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        rank_q[queue] <= '{
            valid: candidate[queue],
            key: key[queue],
            after_last: after_last[queue],
            queue_id: QUEUE_W'(queue)
        };
      end
      for (int group = 0; group < GROUPS; group++) begin
        group_q[group] <= better(better(rank_q[4*group], rank_q[4*group+1]),
                                 better(rank_q[4*group+2], rank_q[4*group+3]));
      end
      best_valid_q <= best.valid;
      best_queue_q <= best.queue_id;
    end
  end

  // The ranking lags a pick by four cycles, so the next pick waits until it has seen the estimate
  // of the last one. The winner must still be a candidate when it is taken.
  assign pick_queue = best_queue_q;
  assign pick = best_valid_q && candidate[pick_queue] && !pick_pend_q && (settle_q == '0) && room_i;
  assign hint_rd_en = pick;
  assign hint_rd_addr = '{queue: pick_queue, slot: next_slot_q[pick_queue]};

  // the picked job gets an entry unless it left in the meantime
  assign alloc_o = pick_pend_q && hint_o.harq_en && !flush_active_i[pick_jid_q.queue] && !pick_gone_q
                && !(gone_valid_i && (gone_jid_i == pick_jid_q));

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic accept_here;
    logic resync_here;
    logic gone_here;
    logic gone_waiting;
    logic leave_here;
    logic count_up;
    logic count_bind;
    logic count_free;
    logic [PICKED_W-1:0] picked_add;
    logic [PICKED_W-1:0] picked_sub;
    logic [PICKED_W:0] picked_next;

    assign accept_here = accept_valid_i && (accept_i.jid.queue == QUEUE_W'(queue));
    // A flush drops descriptors that were never fetched, so the first job after it may skip ring
    // slots. The queue has no waiting job then, and its order restarts at that job's slot.
    assign resync_here = accept_here && resync_q[queue] && !flush_active_i[queue]
                      && (waiting_q[queue] == '0);
    assign gone_here = gone_valid_i && (gone_jid_i.queue == QUEUE_W'(queue));
    assign gone_waiting = gone_here && (waiting_q[queue] != '0)
                       && (gone_jid_i.slot == next_slot_q[queue]);
    // a job picked now, or leaving before it was picked, moves the queue on
    assign leave_here = (pick && (pick_queue == QUEUE_W'(queue))) || gone_waiting;

    assign count_up = alloc_o && (pick_jid_q.queue == QUEUE_W'(queue));
    assign count_bind = bind_valid_i && (bind_queue_i == QUEUE_W'(queue));
    assign count_free = free_valid_i && (free_queue_i == QUEUE_W'(queue));

    // a job gone after its pick takes its estimate out; one gone in its pick cycle never added it
    assign picked_add = (pick_pend_q && !pick_gone_q && (pick_jid_q.queue == QUEUE_W'(queue)))
        ? PICKED_W'(hint_estimate) : '0;
    assign picked_sub = (gone_here && !gone_waiting) ? PICKED_W'(gone_estimate_i) : '0;
    assign picked_next = {1'b0, picked_q[queue]} + {1'b0, picked_add} - {1'b0, picked_sub};

    assign count_o[queue] = queue_count_q[queue];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_slot_q[queue] <= '0;
        waiting_q[queue] <= '0;
        queue_count_q[queue] <= '0;
        resync_q[queue] <= 1'b0;
        picked_q[queue] <= '0;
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
        picked_q[queue]  <= picked_next[PICKED_W-1:0];
      end
    end

    // jobs arrive and leave in ring order
    `GDR_ASSERT(accept_in_order,
                (accept_here && !resync_here)
        |-> (accept_i.jid.slot == SLOT_W'(next_slot_q[queue] + waiting_q[queue])))
    `GDR_ASSERT(resync_not_on_leave, resync_here |-> !leave_here)
    `GDR_ASSERT(waiting_bounded, waiting_q[queue] <= WAITING_W'(RING_SLOTS))
    // a job leaves with the estimate it was accepted with
    `GDR_ASSERT(picked_no_underflow, !picked_next[PICKED_W])
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_q <= QUEUE_W'(NUM_QUEUES - 1);
      pick_pend_q <= 1'b0;
      pick_gone_q <= 1'b0;
      pick_jid_q <= '0;
      settle_q <= '0;
    end else begin
      pick_pend_q <= pick;
      // the picked job may leave in the cycle it is picked
      pick_gone_q <= pick && gone_valid_i && (gone_jid_i == hint_rd_addr);
      if (pick) begin
        rr_q <= pick_queue;
        pick_jid_q <= hint_rd_addr;
        settle_q <= SETTLE_W'(SETTLE);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  logic unused_best;
  assign unused_best = ^{best.key, best.after_last};

  `GDR_ASSERT(hint_matches_pick, pick_pend_q |-> (hint_o.jid == pick_jid_q))
  `GDR_ASSERT(pick_is_candidate, pick |-> (waiting_q[pick_queue] != '0))

endmodule
