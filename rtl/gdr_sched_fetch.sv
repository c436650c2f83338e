`include "gdr_assert.svh"

module gdr_sched_fetch
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic                            clk_i,
    // sampled by disable iff in the hold assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdr_queue_cfg_t                  queue_cfg_i   [NUM_QUEUES],
    input logic           [NUM_QUEUES-1:0] flush_active_i,

    // parsed job, accepted by the scheduler
    input logic                      job_valid_i,
    input gdr_jid_t                  job_jid_i,
    input logic                      job_resync_i,
    input logic                      job_ok_i,
    input logic     [    ADDR_W-1:0] job_addr_i,
    input logic     [JOB_BEAT_W-1:0] job_beats_i,
    input logic     [       E_W-1:0] job_llrs_i,

    // queue head taken by a dispatch or a retire
    input  logic                      take_valid_i,
    input  gdr_jid_t                  take_jid_i,
    input  logic     [    SLOT_W-1:0] head_slot_i   [NUM_QUEUES],
    output logic     [NUM_QUEUES-1:0] considered_o,
    output logic     [NUM_QUEUES-1:0] head_fetched_o,

    // pool pages given back by a retire or a loaded bank
    input logic                   retire_release_valid_i,
    input logic [    QUEUE_W-1:0] retire_release_queue_i,
    input logic [JOB_PAGES_W-1:0] retire_release_pages_i,
    input logic                   load_release_valid_i,
    input logic [    QUEUE_W-1:0] load_release_queue_i,
    input logic [JOB_PAGES_W-1:0] load_release_pages_i,

    output logic         fetch_req_valid_o,
    input  logic         fetch_req_ready_i,
    output gdr_bus_req_t fetch_req_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;

  typedef struct packed {
    logic [ADDR_W-1:0]     addr;
    logic [JOB_BEAT_W-1:0] beats;
    logic [E_W-1:0]        llrs;
    logic                  ok;
  } fetch_entry_t;

  localparam int unsigned ENTRY_W = $bits(fetch_entry_t);

  fetch_entry_t                    wr_entry;
  fetch_entry_t                    rd_entry;
  fetch_entry_t                    cache_q             [NUM_QUEUES];
  logic         [      SLOT_W-1:0] cache_slot_q        [NUM_QUEUES];
  logic         [ JOB_PAGES_W-1:0] cache_pages_q       [NUM_QUEUES];
  logic         [  NUM_QUEUES-1:0] cache_valid_q;
  logic         [  NUM_QUEUES-1:0] cache_busy_q;
  logic         [      SLOT_W-1:0] next_slot_q         [NUM_QUEUES];
  logic         [QUEUE_JOBS_W-1:0] left_q              [NUM_QUEUES];
  logic         [QUEUE_JOBS_W-1:0] considered_q        [NUM_QUEUES];
  logic         [  LA_PAGES_W-1:0] pages_q             [NUM_QUEUES];
  logic         [        JOBS-1:0] fetched_q;

  logic                            refill;
  logic         [     QUEUE_W-1:0] refill_queue;
  logic                            refill_back_q;
  logic         [     QUEUE_W-1:0] refill_back_queue_q;
  logic         [  NUM_QUEUES-1:0] skip;
  logic         [  NUM_QUEUES-1:0] fits;
  logic         [  NUM_QUEUES-1:0] act;
  logic         [  NUM_QUEUES-1:0] act_above;
  logic         [  NUM_QUEUES-1:0] act_pool;
  logic         [  NUM_QUEUES-1:0] grant;
  logic         [  NUM_QUEUES-1:0] above_q;
  logic                            act_valid;
  logic         [     QUEUE_W-1:0] act_queue;
  fetch_entry_t                    act_entry;
  logic         [      SLOT_W-1:0] act_slot;
  logic                            out_free;
  logic                            issue;
  logic         [  NUM_QUEUES-1:0] skipped_q;
  logic         [  NUM_QUEUES-1:0] sent_q;
  logic                            out_take;
  logic         [     QUEUE_W-1:0] out_queue;

  function automatic logic [JOB_PAGES_W-1:0] beats_to_pages(input logic [JOB_BEAT_W-1:0] beats);
    return JOB_PAGES_W'((32'(beats) + POOL_PAGE_BEATS - 1) >> 6);
  endfunction

  assign wr_entry.addr = job_addr_i;
  assign wr_entry.beats = job_beats_i;
  assign wr_entry.llrs = job_llrs_i;
  assign wr_entry.ok = job_ok_i;

  gdr_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(JOBS)
  ) u_fetch_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (refill),
      .rd_addr_i({refill_queue, next_slot_q[refill_queue]}),
      .rd_data_o(rd_entry),
      .wr_en_i  (job_valid_i),
      .wr_addr_i(job_jid_i),
      .wr_data_i(wr_entry)
  );

  // refill one queue cache per cycle, lowest queue first
  always_comb begin
    refill = 1'b0;
    refill_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (!cache_valid_q[q] && !cache_busy_q[q] && (left_q[q] != '0)) begin
        refill = 1'b1;
        refill_queue = QUEUE_W'(q);
      end
    end
  end

  // skip or issue one cached job per cycle, round robin
  logic [NUM_QUEUES-1:0] fits_d;
  logic [NUM_QUEUES-1:0] fits_q;
  logic [LA_PAGES_W-1:0] share_q [NUM_QUEUES];
  logic [LA_PAGES_W-1:0] released[NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      skip[q] = !cache_q[q].ok || flush_active_i[q];
      fits[q] = fits_q[q] && (queue_cfg_i[q].pool_share == share_q[q]);
    end
    act = cache_valid_q & (skip | (fits & {NUM_QUEUES{out_free}}));
  end

  // The share check is registered from the next page count and cached job, so the pick starts
  // at flip-flops. A count taken by this cycle's issue is left out, because that queue's cache
  // is empty in the next cycle. A queue whose share was just written waits one cycle.

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic [JOB_PAGES_W-1:0] cached;
      released[q] = '0;
      if (retire_release_valid_i && (retire_release_queue_i == QUEUE_W'(q))) begin
        released[q] = LA_PAGES_W'(retire_release_pages_i);
      end
      if (load_release_valid_i && (load_release_queue_i == QUEUE_W'(q))) begin
        released[q] = released[q] + LA_PAGES_W'(load_release_pages_i);
      end
      cached = cache_pages_q[q];
      if (refill_back_q && (refill_back_queue_q == QUEUE_W'(q))) begin
        cached = beats_to_pages(rd_entry.beats);
      end
      fits_d[q] = (32'(pages_q[q] - released[q]) + 32'(cached)) <= 32'(queue_cfg_i[q].pool_share);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fits_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        share_q[q] <= '0;
      end
    end else begin
      fits_q <= fits_d;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        share_q[q] <= queue_cfg_i[q].pool_share;
      end
    end
  end

  // A request is issued only into an empty output register. Waiting for the ready of the
  // request in flight would put the pool's share check in front of the pick.
  assign out_free = !fetch_req_valid_o;

  // lowest active queue above the last pick, or else the lowest active queue
  assign act_above = act & above_q;
  assign act_pool = (act_above != '0) ? act_above : act;
  assign grant = act_pool & (~act_pool + 1'b1);
  assign act_valid = (act != '0);

  always_comb begin
    act_queue = '0;
    act_entry = '0;
    act_slot  = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (grant[q]) begin
        act_queue = act_queue | QUEUE_W'(q);
        act_entry = act_entry | cache_q[q];
        act_slot  = act_slot | cache_slot_q[q];
      end
    end
  end

  assign issue = |(grant & ~skip);
  assign out_take = fetch_req_valid_o && fetch_req_ready_i;
  assign out_queue = fetch_req_o.tag[JID_W-1-:QUEUE_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_valid_q <= '0;
      cache_busy_q <= '0;
      refill_back_q <= 1'b0;
      refill_back_queue_q <= '0;
      above_q <= '0;
      fetch_req_valid_o <= 1'b0;
      fetch_req_o <= '0;
      fetched_q <= '0;
      skipped_q <= '0;
      sent_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cache_q[q] <= '0;
        cache_slot_q[q] <= '0;
        cache_pages_q[q] <= '0;
        next_slot_q[q] <= '0;
        left_q[q] <= '0;
        considered_q[q] <= '0;
        pages_q[q] <= '0;
      end
    end else begin
      refill_back_q <= refill;
      refill_back_queue_q <= refill_queue;
      if (refill) begin
        cache_busy_q[refill_queue] <= 1'b1;
        cache_slot_q[refill_queue] <= next_slot_q[refill_queue];
        next_slot_q[refill_queue]  <= next_slot_q[refill_queue] + 1'b1;
      end
      if (job_resync_i) begin
        next_slot_q[job_jid_i.queue] <= job_jid_i.slot;
      end
      if (refill_back_q) begin
        cache_busy_q[refill_back_queue_q] <= 1'b0;
        cache_valid_q[refill_back_queue_q] <= 1'b1;
        cache_q[refill_back_queue_q] <= rd_entry;
        cache_pages_q[refill_back_queue_q] <= beats_to_pages(rd_entry.beats);
      end

      if (act_valid) begin
        above_q <= ~(grant | (grant - 1'b1));
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (grant[q]) begin
          cache_valid_q[q] <= 1'b0;
        end
      end
      if (issue) begin
        fetch_req_valid_o <= 1'b1;
        fetch_req_o.addr  <= act_entry.addr;
        fetch_req_o.beats <= BUS_BEATS_W'(act_entry.beats);
        fetch_req_o.llrs  <= act_entry.llrs;
        fetch_req_o.tag   <= {act_queue, act_slot};
      end else if (out_take) begin
        fetch_req_valid_o <= 1'b0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (grant[q] && !skip[q]) begin
          fetched_q[{QUEUE_W'(q), cache_slot_q[q]}] <= 1'b1;
        end
      end
      if (take_valid_i) begin
        fetched_q[take_jid_i] <= 1'b0;
      end

      // skips and sent requests reach the considered counts one cycle late, keeping the
      // pool's ready off the count adders
      skipped_q <= grant & skip;
      sent_q <= '0;
      if (out_take) begin
        sent_q[out_queue] <= 1'b1;
      end

      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [QUEUE_JOBS_W-1:0] left;
        logic [QUEUE_JOBS_W-1:0] considered;
        left = left_q[q];
        if (job_valid_i && (job_jid_i.queue == QUEUE_W'(q))) begin
          left = left + 1'b1;
        end
        if (refill && (refill_queue == QUEUE_W'(q))) begin
          left = left - 1'b1;
        end
        left_q[q] <= left;

        considered = considered_q[q] + QUEUE_JOBS_W'(skipped_q[q]) + QUEUE_JOBS_W'(sent_q[q]);
        if (take_valid_i && (take_jid_i.queue == QUEUE_W'(q))) begin
          considered = considered - 1'b1;
        end
        considered_q[q] <= considered;

        // the issue only selects between two sums formed in parallel
        if (grant[q] && !skip[q]) begin
          pages_q[q] <= pages_q[q] + LA_PAGES_W'(cache_pages_q[q]) - released[q];
        end else begin
          pages_q[q] <= pages_q[q] - released[q];
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      considered_o[q] = (considered_q[q] != '0);
    end
  end

  // whether the head of each queue has a fetch to give back, ahead of the retire choice
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      head_fetched_o[q] = fetched_q[{QUEUE_W'(q), head_slot_i[q]}];
    end
  end

`ifndef SYNTHESIS
  logic resync_queue_empty;

  assign resync_queue_empty = (left_q[job_jid_i.queue] == '0) && !cache_valid_q[job_jid_i.queue]
                              && !cache_busy_q[job_jid_i.queue];

  `GDR_ASSERT(resync_when_empty, job_resync_i |-> resync_queue_empty)

  logic [NUM_QUEUES-1:0] fits_direct;
  logic [NUM_QUEUES-1:0] share_held;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      fits_direct[q] = (32'(pages_q[q]) + 32'(cache_pages_q[q])) <= 32'(queue_cfg_i[q].pool_share);
      share_held[q]  = (queue_cfg_i[q].pool_share == share_q[q]);
    end
  end

  // a queue whose share changed in this cycle may only be held back
  `GDR_ASSERT(fits_safe, (cache_valid_q & fits & ~fits_direct) == '0)
  `GDR_ASSERT(fits_exact, (cache_valid_q & share_held & fits_direct & ~fits) == '0)
`endif

  `GDR_ASSERT(take_only_considered, take_valid_i |-> considered_o[take_jid_i.queue])
  `GDR_ASSERT(issue_only_free, issue |-> out_free)
  `GDR_ASSERT(grant_one_hot, $onehot0(grant))
  `GDR_ASSERT_HOLD(fetch_hold, fetch_req_valid_o, fetch_req_ready_i, fetch_req_o)

endmodule
