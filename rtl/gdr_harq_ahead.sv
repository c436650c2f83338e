`include "gdr_assert.svh"

module gdr_harq_ahead
  import gdr_pkg::*;
#(
    parameter  int unsigned NUM_CTX   = 16,
    parameter  int unsigned PAGES     = 24,
    parameter  int unsigned ENTRIES   = 8,
    parameter  int unsigned PER_QUEUE = 4,
    localparam int unsigned CTX_W     = $clog2(NUM_CTX),
    localparam int unsigned BUF_W     = $clog2(PAGES)
) (
    input logic                       clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_QUEUES-1:0]      flush_active_i,
    input logic [NUM_QUEUES-1:0][7:0] weight_i,

    // jobs entering and leaving the scheduler, in ring order per queue
    input logic          accept_valid_i,
    input gdr_harq_req_t accept_i,
    input logic          gone_valid_i,
    input gdr_jid_t      gone_jid_i,

    // no job in flight writes the code block of the staged entry
    output logic [QUEUE_W-1:0] wait_queue_o,
    output logic [ PROC_W-1:0] wait_proc_o,
    output logic [   CB_W-1:0] wait_cb_o,
    input  logic               wait_i,

    // process lookup
    output logic                             peek_valid_o,
    input  logic                             peek_ready_i,
    output gdr_harq_req_t                    peek_o,
    input  logic                             peek_page_valid_i,
    input  logic          [   CB_PAGE_W-1:0] peek_page_slot_i,
    input  logic          [ HARQ_PAGE_W-1:0] peek_page_i,
    input  logic                             peek_done_i,
    input  logic          [MAX_CB_PAGES-1:0] peek_written_i,

    // process events
    input logic                        detach_valid_i,
    input logic          [QUEUE_W-1:0] detach_queue_i,
    input logic          [ PROC_W-1:0] detach_proc_i,
    input logic                        res_valid_i,
    input gdr_harq_req_t               res_i,
    input logic                        res_combine_i,
    input logic          [  CTX_W-1:0] res_ctx_i,

    // page reads to the back end and their words
    output logic                   rd_valid_o,
    input  logic                   rd_ready_i,
    output logic [HARQ_PAGE_W-1:0] rd_page_o,
    output logic [      BUF_W-1:0] rd_buf_o,
    input  logic                   ret_valid_i,
    input  logic [      BUF_W-1:0] ret_buf_i,
    input  logic [     DATA_W-1:0] ret_data_i,
    input  logic                   ret_error_i,

    // prefetch of a dispatched job from the buffer
    input  logic [       CTX_W-1:0] job_ctx_i,
    output logic                    job_bound_o,
    output logic [MAX_CB_PAGES-1:0] job_written_o,
    input  logic                    take_i,
    input  logic                    drop_i,
    output logic                    data_valid_o,
    input  logic                    data_ready_i,
    output logic [      DATA_W-1:0] data_o,
    output logic                    data_error_o,
    output logic                    data_last_o,

    output logic [NUM_QUEUES-1:0] pending_o,
    output logic [       BUF_W:0] pages_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;
  localparam int unsigned ENT_W = $clog2(ENTRIES);
  localparam int unsigned WORDS = PAGES * HARQ_PAGE_WORDS;
  localparam int unsigned WORD_AW = $clog2(WORDS);
  localparam int unsigned STORE_W = HARQ_WORD_LLRS * LLR_W;
  localparam int unsigned WAITING_W = SLOT_W + 1;
  localparam int unsigned OUT_W = CB_PAGE_W + 1;
  localparam int unsigned TOTAL_W = 8 + QUEUE_W;
  localparam int unsigned SHARE_W = BUF_W + 2 + TOTAL_W;
  localparam int unsigned GROUPS = NUM_QUEUES / 4;
  localparam int unsigned GROUP_W = 8 + 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT,
    ST_PEEK,
    ST_ALLOC,
    ST_ISSUE,
    ST_END
  } state_e;

  // jobs of each queue not yet picked
  logic [SLOT_W-1:0] next_slot_q[NUM_QUEUES];
  logic [WAITING_W-1:0] waiting_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] resync_q;
  logic [QUEUE_W-1:0] rr_q;
  logic [ENT_W:0] queue_count_q[NUM_QUEUES];
  logic pick_pend_q;
  logic pick_gone_q;
  gdr_jid_t pick_jid_q;

  // entries
  logic [ENTRIES-1:0] valid_q;
  logic [ENTRIES-1:0] staged_q;
  logic [ENTRIES-1:0] discard_q;
  logic [ENTRIES-1:0] bound_q;
  logic [ENTRIES-1:0] issued_q;
  logic [ENTRIES-1:0] sent_q;
  logic [CTX_W-1:0] ctx_q[ENTRIES];
  gdr_harq_req_t req_q[ENTRIES];
  logic [MAX_CB_PAGES-1:0] written_q[ENTRIES];
  logic [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] chain_q[ENTRIES];
  logic [MAX_CB_PAGES-1:0][BUF_W-1:0] buf_q[ENTRIES];
  logic [OUT_W-1:0] outstanding_q[ENTRIES];
  logic [PAGES-1:0] held_q[ENTRIES];

  // buffer pages
  logic [PAGES-1:0] free_map_q;
  logic [PAGES-1:0] landed_q;
  logic [PAGES-1:0] page_error_q;
  logic [ENT_W-1:0] owner_q[PAGES];
  logic [5:0] ret_word_q;

  // staging of one entry at a time, in pick order
  state_e state_q;
  logic [ENT_W-1:0] stage_q;
  logic [MAX_CB_PAGES-1:0] to_issue_q;

  // stream of a bound entry
  logic stream_q;
  logic [ENT_W-1:0] stream_ent_q;
  logic [MAX_CB_PAGES-1:0] stream_left_q;
  logic [5:0] stream_word_q;
  logic out_valid_q;
  logic out_error_q;
  logic out_last_q;

  // pick
  logic [NUM_QUEUES-1:0] candidate;
  logic [NUM_QUEUES-1:0] after_last;
  logic [NUM_QUEUES-1:0] preferred;
  logic pick;
  logic [QUEUE_W-1:0] pick_queue;
  logic open_valid;
  logic [ENT_W-1:0] open_ent;
  logic [ENT_W:0] queue_entries[NUM_QUEUES];
  logic hint_rd_en;
  gdr_jid_t hint_rd_addr;
  gdr_harq_req_t hint;
  logic alloc;
  logic [ENTRIES-1:0] bound_now;

  // order of staging
  logic order_push_ready;
  logic order_valid;
  logic order_pop;
  logic [ENT_W-1:0] order_ent;
  logic order_push;
  logic [ENT_W-1:0] order_push_ent;
  logic pass;

  // pages each queue holds and its share of the buffer
  logic [BUF_W:0] queue_pages_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] busy;
  logic [7:0] busy_weight_q[NUM_QUEUES];
  logic [GROUP_W-1:0] group_weight_q[GROUPS];
  logic [TOTAL_W-1:0] weight_total_q;
  logic [7:0] weight[NUM_QUEUES];
  logic [BUF_W+1:0] want_q;
  logic held_none_q;
  logic [SHARE_W-1:0] limit_q;
  logic alloc_seen_q;
  logic share_ok_q;
  logic share_fresh_q;
  logic [QUEUE_W-1:0] stage_queue;
  logic [CB_PAGE_W:0] release_pages;
  // pages that leave a queue are subtracted a cycle late, for timing, which only overstates them
  logic sent_late_q;
  logic [QUEUE_W-1:0] sent_queue_q;
  logic release_late_q;
  logic [QUEUE_W-1:0] release_queue_q;
  logic [CB_PAGE_W:0] release_pages_q;
  logic fits;

  // buffer page choice and issue
  logic [CB_PAGE_W-1:0] issue_slot;
  logic [BUF_W-1:0] free_page;
  logic [BUF_W:0] free_count;
  logic [CB_PAGE_W:0] need;
  logic issue;

  // release
  logic [ENTRIES-1:0] done_map;
  logic release_valid;
  logic [ENT_W-1:0] release_ent;

  // bound entry of the job at the head of the prefetch order
  logic [ENTRIES-1:0] job_map;
  logic [ENT_W-1:0] job_ent;

  // stream
  logic [CB_PAGE_W-1:0] stream_slot;
  logic [BUF_W-1:0] stream_page;
  logic stream_rd;
  logic stream_page_end;
  logic stream_end;
  logic [ENT_W-1:0] ret_owner;
  logic ret_page_end;

  logic ram_rd_en;
  logic [WORD_AW-1:0] ram_rd_addr;
  logic [STORE_W-1:0] ram_rd_data;

  // accepted jobs, indexed by job identity
  gdr_ram_1r1w #(
      .WIDTH($bits(gdr_harq_req_t)),
      .DEPTH(JOBS)
  ) u_hints (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (hint_rd_en),
      .rd_addr_i(hint_rd_addr),
      .rd_data_o(hint),
      .wr_en_i  (accept_valid_i),
      .wr_addr_i(accept_i.jid),
      .wr_data_i(accept_i)
  );

  // unbound entries per queue, counted as entries are taken, bound and released; the count from
  // the entries themselves is kept for the assertion below
  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_entries[queue] = '0;
    end
    for (int ent = 0; ent < ENTRIES; ent++) begin
      if (valid_q[ent] && !bound_q[ent]) begin
        queue_entries[req_q[ent].jid.queue] = queue_entries[req_q[ent].jid.queue] + 1'b1;
      end
    end
  end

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

  always_comb begin
    open_valid = 1'b0;
    open_ent   = '0;
    for (int ent = ENTRIES - 1; ent >= 0; ent--) begin
      if (!valid_q[ent]) begin
        open_valid = 1'b1;
        open_ent   = ENT_W'(ent);
      end
    end
  end

  assign pick = (candidate != '0) && !pick_pend_q && open_valid && order_push_ready;
  assign hint_rd_en = pick;
  assign hint_rd_addr = '{queue: pick_queue, slot: next_slot_q[pick_queue]};

  // the picked job gets an entry unless it left in the meantime
  assign alloc = pick_pend_q && hint.harq_en && !flush_active_i[pick_jid_q.queue] && !pick_gone_q
              && !(gone_valid_i && (gone_jid_i == pick_jid_q));

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic accept_here;
    logic leave_here;
    logic count_up;
    logic count_bind;
    logic count_release;

    logic resync_here;

    assign accept_here = accept_valid_i && (accept_i.jid.queue == QUEUE_W'(queue));
    // A flush drops descriptors that were never fetched, so the first job after it may skip ring
    // slots. The queue has no waiting job then, and its order restarts at that job's slot.
    assign resync_here = accept_here && resync_q[queue] && !flush_active_i[queue]
                      && (waiting_q[queue] == '0);
    // a job picked now, or leaving before it was picked, moves the queue on
    assign leave_here = (pick && (pick_queue == QUEUE_W'(queue)))
                     || (gone_valid_i && (gone_jid_i.queue == QUEUE_W'(queue))
                         && (waiting_q[queue] != '0) && (gone_jid_i.slot == next_slot_q[queue]));

    logic page_taken;
    logic page_sent;
    logic page_released;

    assign page_taken = issue && (stage_queue == QUEUE_W'(queue));
    assign page_sent = sent_late_q && (sent_queue_q == QUEUE_W'(queue));
    assign page_released = release_late_q && (release_queue_q == QUEUE_W'(queue));
    assign busy[queue] = (waiting_q[queue] != '0) || (queue_count_q[queue] != '0)
                      || (queue_pages_q[queue] != '0);
    assign weight[queue] = (weight_i[queue] == '0) ? 8'd1 : weight_i[queue];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queue_pages_q[queue] <= '0;
      end else begin
        queue_pages_q[queue] <= queue_pages_q[queue] + (BUF_W + 1)'(page_taken)
                              - (BUF_W + 1)'(page_sent)
                              - (page_released ? (BUF_W + 1)'(release_pages_q) : '0);
      end
    end

    assign count_up = alloc && (pick_jid_q.queue == QUEUE_W'(queue));
    assign count_bind = (bound_now != '0) && (res_i.jid.queue == QUEUE_W'(queue));
    assign count_release = release_valid && !bound_q[release_ent]
                        && (req_q[release_ent].jid.queue == QUEUE_W'(queue));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        next_slot_q[queue] <= '0;
        waiting_q[queue] <= '0;
        queue_count_q[queue] <= '0;
        resync_q[queue] <= 1'b0;
      end else begin
        queue_count_q[queue] <= queue_count_q[queue] + (ENT_W + 1)'(count_up)
                              - (ENT_W + 1)'(count_bind) - (ENT_W + 1)'(count_release);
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
    `GDR_ASSERT(queue_count_matches, queue_count_q[queue] == queue_entries[queue])
  end

  gdr_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(ENTRIES)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(order_push),
      .push_ready_o(order_push_ready),
      .push_data_i (order_push_ent),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_ent),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // lowest written page not yet issued, lowest free buffer page
  always_comb begin
    issue_slot = '0;
    for (int slot = MAX_CB_PAGES - 1; slot >= 0; slot--) begin
      if (to_issue_q[slot]) begin
        issue_slot = CB_PAGE_W'(slot);
      end
    end
    free_page  = '0;
    free_count = '0;
    for (int page = PAGES - 1; page >= 0; page--) begin
      if (free_map_q[page]) begin
        free_page = BUF_W'(page);
      end
      free_count = free_count + (BUF_W + 1)'(free_map_q[page]);
    end
    need = '0;
    for (int slot = 0; slot < MAX_CB_PAGES; slot++) begin
      need = need + (CB_PAGE_W + 1)'(written_q[stage_q][slot]);
    end
    release_pages = '0;
    for (int page = 0; page < PAGES; page++) begin
      release_pages = release_pages + (CB_PAGE_W + 1)'(held_q[release_ent][page]);
    end
  end

  // A queue takes buffer pages only up to its weight's share of the buffer among the busy queues,
  // (pages + need) * total weight <= PAGES * weight, and a queue that holds no pages may always
  // take one job. The weight sum takes three register stages and the check two, and the check
  // counts only once the entry has waited in ST_ALLOC for both. Late figures are safe because the
  // pages of the staged queue only fall while it waits there.
  assign stage_queue = req_q[stage_q].jid.queue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        busy_weight_q[queue] <= '0;
      end
      for (int group = 0; group < GROUPS; group++) begin
        group_weight_q[group] <= '0;
      end
      weight_total_q <= '0;
      want_q <= '0;
      held_none_q <= 1'b0;
      limit_q <= '0;
      alloc_seen_q <= 1'b0;
      share_ok_q <= 1'b0;
      share_fresh_q <= 1'b0;
    end else begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        busy_weight_q[queue] <= busy[queue] ? weight[queue] : '0;
      end
      for (int group = 0; group < GROUPS; group++) begin
        group_weight_q[group] <= GROUP_W'(busy_weight_q[4*group])
                               + GROUP_W'(busy_weight_q[4*group+1])
                               + GROUP_W'(busy_weight_q[4*group+2])
                               + GROUP_W'(busy_weight_q[4*group+3]);
      end
      weight_total_q <= TOTAL_W'(group_weight_q[0]) + TOTAL_W'(group_weight_q[1])
                      + TOTAL_W'(group_weight_q[2]) + TOTAL_W'(group_weight_q[3]);

      want_q <= (BUF_W + 2)'(queue_pages_q[stage_queue]) + (BUF_W + 2)'(need);
      held_none_q <= (queue_pages_q[stage_queue] == '0);
      limit_q <= SHARE_W'(PAGES) * SHARE_W'(weight[stage_queue]);
      alloc_seen_q <= (state_q == ST_ALLOC);
      share_ok_q <= held_none_q || (SHARE_W'(want_q) * SHARE_W'(weight_total_q) <= limit_q);
      share_fresh_q <= alloc_seen_q && (state_q == ST_ALLOC);
    end
  end

  assign fits = share_fresh_q && share_ok_q && (free_count >= (BUF_W + 1)'(need));

  // an entry that waits for buffer pages goes behind the entries picked after it, so a large
  // block never holds back smaller ones that fit; it is not peeked again
  assign pass = (state_q == ST_ALLOC) && !discard_q[stage_q] && share_fresh_q && !fits
             && order_valid && !alloc;
  assign order_push = alloc || pass;
  assign order_push_ent = alloc ? open_ent : stage_q;
  assign order_pop = (state_q == ST_IDLE) && order_valid;
  assign wait_queue_o = req_q[stage_q].jid.queue;
  assign wait_proc_o = req_q[stage_q].proc;
  assign wait_cb_o = req_q[stage_q].cb_index;
  assign peek_valid_o = (state_q == ST_WAIT) && !discard_q[stage_q] && !wait_i;
  assign peek_o = req_q[stage_q];
  assign rd_valid_o = (state_q == ST_ISSUE) && !discard_q[stage_q];
  assign rd_page_o = chain_q[stage_q][issue_slot];
  assign rd_buf_o = free_page;
  assign issue = rd_valid_o && rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      stage_q <= '0;
      to_issue_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (order_valid) begin
            stage_q <= order_ent;
            state_q <= (written_q[order_ent] != '0) ? ST_ALLOC : ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (discard_q[stage_q]) begin
            state_q <= ST_END;
          end else if (peek_valid_o && peek_ready_i) begin
            state_q <= ST_PEEK;
          end
        end
        ST_PEEK: begin
          if (peek_done_i) begin
            state_q <= (peek_written_i == '0) ? ST_END : ST_ALLOC;
          end
        end
        // every page of the block is taken before its first read, so a partly read entry never
        // waits for pages held by entries behind it
        ST_ALLOC: begin
          if (discard_q[stage_q]) begin
            state_q <= ST_END;
          end else if (fits) begin
            to_issue_q <= written_q[stage_q];
            state_q <= ST_ISSUE;
          end else if (pass) begin
            state_q <= ST_IDLE;
          end
        end
        ST_ISSUE: begin
          if (discard_q[stage_q]) begin
            state_q <= ST_END;
          end else if (issue) begin
            to_issue_q[issue_slot] <= 1'b0;
            if ((to_issue_q & ~(MAX_CB_PAGES'(1) << issue_slot)) == '0) begin
              state_q <= ST_END;
            end
          end
        end
        ST_END: begin
          state_q <= ST_IDLE;
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // entry freed when its job is done with it and every read has returned
  always_comb begin
    for (int ent = 0; ent < ENTRIES; ent++) begin
      done_map[ent] = valid_q[ent] && !staged_q[ent] && (discard_q[ent] || sent_q[ent])
                   && (outstanding_q[ent] == '0) && !(stream_q && (stream_ent_q == ENT_W'(ent)));
    end
    release_valid = 1'b0;
    release_ent   = '0;
    for (int ent = ENTRIES - 1; ent >= 0; ent--) begin
      if (done_map[ent]) begin
        release_valid = 1'b1;
        release_ent   = ENT_W'(ent);
      end
    end
  end

  assign ret_owner = owner_q[ret_buf_i];
  assign ret_page_end = ret_valid_i && (ret_word_q == 6'd63);

  // job at the head of the prefetch order
  always_comb begin
    job_ent = '0;
    for (int ent = 0; ent < ENTRIES; ent++) begin
      job_map[ent] = valid_q[ent] && bound_q[ent] && !sent_q[ent] && !discard_q[ent]
                  && (ctx_q[ent] == job_ctx_i);
      if (job_map[ent]) begin
        job_ent = ENT_W'(ent);
      end
    end
  end

  assign job_bound_o   = job_map != '0;
  assign job_written_o = written_q[job_ent];

  // per-entry state
  for (genvar ent = 0; ent < ENTRIES; ent++) begin : g_ent
    logic mine;
    logic kill;
    logic bind_here;

    assign mine = valid_q[ent] && !bound_q[ent];
    assign bound_now[ent] = bind_here;
    assign bind_here = mine && res_valid_i && (res_i.jid == req_q[ent].jid) && res_combine_i
               && !discard_q[ent] && !staged_q[ent];
    // events that may change the soft bits the entry read
    assign kill = mine && (
        (detach_valid_i && (detach_queue_i == req_q[ent].jid.queue)
                        && (detach_proc_i == req_q[ent].proc))
        || (res_valid_i && (res_i.jid == req_q[ent].jid) && !bind_here)
        || (res_valid_i && (res_i.jid != req_q[ent].jid)
            && (res_i.jid.queue == req_q[ent].jid.queue) && (res_i.proc == req_q[ent].proc)
            && (res_i.cb_index == req_q[ent].cb_index))
        || flush_active_i[req_q[ent].jid.queue]
        || (gone_valid_i && (gone_jid_i == req_q[ent].jid))
        || ((state_q == ST_PEEK) && peek_done_i && (stage_q == ENT_W'(ent))
            && (peek_written_i == '0)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[ent] <= 1'b0;
        staged_q[ent] <= 1'b0;
        discard_q[ent] <= 1'b0;
        bound_q[ent] <= 1'b0;
        issued_q[ent] <= 1'b0;
        sent_q[ent] <= 1'b0;
        outstanding_q[ent] <= '0;
        held_q[ent] <= '0;
        written_q[ent] <= '0;
      end else if (alloc && (open_ent == ENT_W'(ent))) begin
        valid_q[ent] <= 1'b1;
        staged_q[ent] <= 1'b1;
        discard_q[ent] <= 1'b0;
        bound_q[ent] <= 1'b0;
        issued_q[ent] <= 1'b0;
        sent_q[ent] <= 1'b0;
        outstanding_q[ent] <= '0;
        held_q[ent] <= '0;
        written_q[ent] <= '0;
      end else begin
        if (release_valid && (release_ent == ENT_W'(ent))) begin
          valid_q[ent] <= 1'b0;
        end
        if ((state_q == ST_END) && (stage_q == ENT_W'(ent))) begin
          staged_q[ent] <= 1'b0;
          issued_q[ent] <= !discard_q[ent];
        end
        if (kill || (drop_i && job_map[ent])) begin
          discard_q[ent] <= 1'b1;
        end
        if (bind_here) begin
          bound_q[ent] <= 1'b1;
        end
        if (stream_end && (stream_ent_q == ENT_W'(ent))) begin
          sent_q[ent] <= 1'b1;
        end
        if ((state_q == ST_PEEK) && peek_done_i && (stage_q == ENT_W'(ent))) begin
          written_q[ent] <= peek_written_i;
        end
        if (issue && (stage_q == ENT_W'(ent)) && !(ret_page_end && (ret_owner == ENT_W'(ent)))) begin
          outstanding_q[ent] <= outstanding_q[ent] + 1'b1;
        end else if (!(issue && (stage_q == ENT_W'(ent))) && ret_page_end
                     && (ret_owner == ENT_W'(ent))) begin
          outstanding_q[ent] <= outstanding_q[ent] - 1'b1;
        end
        // pages come back to the free map page by page when sent, the rest at release
        held_q[ent] <= (held_q[ent]
                        | ((issue && (stage_q == ENT_W'(ent))) ? (PAGES'(1) << free_page) : '0))
                     & ~((stream_rd && stream_page_end && (stream_ent_q == ENT_W'(ent)))
                         ? (PAGES'(1) << stream_page) : '0)
                     & ~((release_valid && (release_ent == ENT_W'(ent))) ? '1 : '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc && (open_ent == ENT_W'(ent))) begin
        req_q[ent] <= hint;
      end
      if (bind_here) begin
        ctx_q[ent] <= res_ctx_i;
      end
      if ((state_q == ST_PEEK) && peek_page_valid_i && (stage_q == ENT_W'(ent))) begin
        chain_q[ent][peek_page_slot_i] <= peek_page_i;
      end
      if (issue && (stage_q == ENT_W'(ent))) begin
        buf_q[ent][issue_slot] <= free_page;
      end
    end

    `GDR_ASSERT(bind_after_issue, bind_here |-> issued_q[ent])
    `GDR_ASSERT(outstanding_bounded, 32'(outstanding_q[ent]) <= MAX_CB_PAGES)
    `GDR_ASSERT(held_after_release, !valid_q[ent] |-> (held_q[ent] == '0))
  end

  // buffer page map
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_map_q <= '1;
      landed_q <= '0;
      page_error_q <= '0;
      ret_word_q <= '0;
      rr_q <= QUEUE_W'(NUM_QUEUES - 1);
      pick_pend_q <= 1'b0;
      pick_gone_q <= 1'b0;
      pick_jid_q <= '0;
      sent_late_q <= 1'b0;
      sent_queue_q <= '0;
      release_late_q <= 1'b0;
      release_queue_q <= '0;
      release_pages_q <= '0;
    end else begin
      free_map_q <= (free_map_q & ~(issue ? (PAGES'(1) << free_page) : '0))
                  | ((stream_rd && stream_page_end) ? (PAGES'(1) << stream_page) : '0)
                  | (release_valid ? held_q[release_ent] : '0);
      if (issue) begin
        landed_q[free_page] <= 1'b0;
        page_error_q[free_page] <= 1'b0;
      end
      if (ret_page_end) begin
        landed_q[ret_buf_i] <= 1'b1;
      end
      if (ret_valid_i && ret_error_i) begin
        page_error_q[ret_buf_i] <= 1'b1;
      end
      if (ret_valid_i) begin
        ret_word_q <= ret_word_q + 1'b1;
      end
      sent_late_q <= stream_rd && stream_page_end;
      sent_queue_q <= req_q[stream_ent_q].jid.queue;
      release_late_q <= release_valid;
      release_queue_q <= req_q[release_ent].jid.queue;
      release_pages_q <= release_pages;
      pick_pend_q <= pick;
      // the picked job may leave in the cycle it is picked
      pick_gone_q <= pick && gone_valid_i && (gone_jid_i == hint_rd_addr);
      if (pick) begin
        rr_q <= pick_queue;
        pick_jid_q <= hint_rd_addr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      owner_q[free_page] <= stage_q;
    end
  end

  // stream of the bound entry, page by page once each page has landed
  always_comb begin
    stream_slot = '0;
    for (int slot = MAX_CB_PAGES - 1; slot >= 0; slot--) begin
      if (stream_left_q[slot]) begin
        stream_slot = CB_PAGE_W'(slot);
      end
    end
  end

  assign stream_page = buf_q[stream_ent_q][stream_slot];
  assign stream_rd = stream_q && landed_q[stream_page] && (!out_valid_q || data_ready_i);
  assign stream_page_end = (stream_word_q == 6'd63);
  assign stream_end = stream_rd && stream_page_end
                   && ((stream_left_q & ~(MAX_CB_PAGES'(1) << stream_slot)) == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= 1'b0;
      stream_ent_q <= '0;
      stream_left_q <= '0;
      stream_word_q <= '0;
      out_valid_q <= 1'b0;
      out_error_q <= 1'b0;
      out_last_q <= 1'b0;
    end else begin
      if (take_i) begin
        stream_q <= 1'b1;
        stream_ent_q <= job_ent;
        stream_left_q <= written_q[job_ent];
        stream_word_q <= '0;
      end else if (stream_rd) begin
        stream_word_q <= stream_word_q + 1'b1;
        if (stream_page_end) begin
          stream_left_q[stream_slot] <= 1'b0;
        end
        if (stream_end) begin
          stream_q <= 1'b0;
        end
      end
      if (stream_rd) begin
        out_valid_q <= 1'b1;
        out_error_q <= page_error_q[stream_page];
        out_last_q  <= stream_end;
      end else if (data_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign ram_rd_en   = stream_rd;
  assign ram_rd_addr = {stream_page, stream_word_q};

  // prefetch buffer
  gdr_ram_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(WORDS)
  ) u_buffer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ret_valid_i),
      .wr_addr_i({ret_buf_i, ret_word_q}),
      // a failed read stores no soft bits
      .wr_data_i(ret_error_i ? '0 : ret_data_i[STORE_W-1:0])
  );

  assign data_valid_o = out_valid_q;
  assign data_o = {{(DATA_W - STORE_W) {1'b0}}, ram_rd_data};
  assign data_error_o = out_error_q;
  assign data_last_o = out_last_q;

  // observation
  always_comb begin
    pending_o = '0;
    for (int ent = 0; ent < ENTRIES; ent++) begin
      if (valid_q[ent] && !bound_q[ent] && !discard_q[ent]
          && (outstanding_q[ent] != '0 || issued_q[ent])) begin
        pending_o[req_q[ent].jid.queue] = 1'b1;
      end
    end
    pages_o = (BUF_W + 1)'(PAGES) - free_count;
  end

  logic held_overlap;
  logic [BUF_W:0] held_count;

  always_comb begin
    held_overlap = 1'b0;
    held_count   = '0;
    for (int page = 0; page < PAGES; page++) begin
      logic seen;
      seen = free_map_q[page];
      for (int ent = 0; ent < ENTRIES; ent++) begin
        if (held_q[ent][page]) begin
          held_overlap = held_overlap || seen;
          seen = 1'b1;
        end
      end
      held_count = held_count + (BUF_W + 1)'(seen);
    end
  end

  logic [BUF_W:0] queue_held[NUM_QUEUES];

  always_comb begin
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      queue_held[queue] = '0;
    end
    for (int ent = 0; ent < ENTRIES; ent++) begin
      for (int page = 0; page < PAGES; page++) begin
        if (held_q[ent][page]) begin
          queue_held[req_q[ent].jid.queue] = queue_held[req_q[ent].jid.queue] + 1'b1;
        end
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_held
    logic [BUF_W:0] leaving;

    assign leaving = ((sent_late_q && (sent_queue_q == QUEUE_W'(queue))) ? (BUF_W + 1)'(1) : '0)
                   + ((release_late_q && (release_queue_q == QUEUE_W'(queue)))
                      ? (BUF_W + 1)'(release_pages_q) : '0);

    `GDR_ASSERT(queue_pages_match, queue_pages_q[queue] == queue_held[queue] + leaving)
  end

  logic unused;
  assign unused = ^{ret_data_i[DATA_W-1:STORE_W], res_i.ndi, res_i.harq_en, res_i.bg, res_i.zc,
                    res_i.ncb, res_i.cb_pages};

  // every buffer page is free or held by exactly one entry
  `GDR_ASSERT(page_one_owner, !held_overlap)
  `GDR_ASSERT(page_accounted, held_count == (BUF_W + 1)'(PAGES))
  `GDR_ASSERT(issue_has_page, issue |-> free_map_q[free_page])
  `GDR_ASSERT(return_expected, ret_valid_i |-> (outstanding_q[ret_owner] != '0))
  `GDR_ASSERT(return_to_held_page, ret_valid_i |-> held_q[ret_owner][ret_buf_i])
  `GDR_ASSERT(stream_landed_only, stream_rd |-> landed_q[stream_page])
  `GDR_ASSERT(take_on_bound, take_i |-> (job_bound_o && !stream_q))
  `GDR_ASSERT(one_bound_per_job, $countones(job_map) <= 1)
  `GDR_ASSERT(peek_result_staged, peek_done_i |-> (state_q == ST_PEEK))
  `GDR_ASSERT(pass_has_room, pass |-> order_push_ready)
  `GDR_ASSERT_HOLD(data_hold, data_valid_o, data_ready_i, {data_o, data_error_o, data_last_o})
  `GDR_ASSERT(hint_matches_pick, pick_pend_q |-> (hint.jid == pick_jid_q))
  `GDR_ASSERT_KNOWN(rd_valid_known, rd_valid_o)
  `GDR_ASSERT_KNOWN(data_valid_known, data_valid_o)

endmodule
