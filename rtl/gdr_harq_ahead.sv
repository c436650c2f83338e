`include "gdr_assert.svh"

module gdr_harq_ahead
  import gdr_pkg::*;
  import gdr_sched_pkg::DEFICIT_W;
#(
    parameter  int unsigned NUM_CTX   = 16,
    parameter  int unsigned PAGES     = 24,
    parameter  int unsigned ENTRIES   = 8,
    parameter  int unsigned PER_QUEUE = 4,
    localparam int unsigned CTX_W     = $clog2(NUM_CTX),
    localparam int unsigned BUF_W     = $clog2(PAGES)
) (
    input logic                         clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic        [NUM_QUEUES-1:0] flush_active_i,
    input logic signed [ DEFICIT_W-1:0] deficit_i     [NUM_QUEUES],

    // jobs entering and leaving the scheduler, in ring order per queue
    input logic                        accept_valid_i,
    input gdr_harq_req_t               accept_i,
    input logic          [CYCLE_W-1:0] accept_estimate_i,
    input logic                        gone_valid_i,
    input gdr_jid_t                    gone_jid_i,
    input logic          [CYCLE_W-1:0] gone_estimate_i,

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

  localparam int unsigned ENT_W = $clog2(ENTRIES);
  localparam int unsigned OUT_W = CB_PAGE_W + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_WAIT,
    ST_PEEK,
    ST_ALLOC,
    ST_ISSUE,
    ST_END
  } state_e;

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
  logic [OUT_W-1:0] outstanding_q[ENTRIES];

  // staging of one entry at a time, in pick order
  state_e state_q;
  logic [ENT_W-1:0] stage_q;
  logic [MAX_CB_PAGES-1:0] to_issue_q;

  // pick
  logic open_valid;
  logic [ENT_W-1:0] open_ent;
  logic alloc;
  gdr_harq_req_t hint;
  logic [NUM_QUEUES-1:0][ENT_W:0] queue_count;
  logic [ENT_W:0] queue_entries[NUM_QUEUES];
  logic [ENTRIES-1:0] bound_now;
  logic free_unbound;

  // order of staging
  logic order_valid;
  logic order_pop;
  logic [ENT_W-1:0] order_ent;
  logic pass;
  logic fits;

  // page reads
  logic [CB_PAGE_W-1:0] issue_slot;
  logic [BUF_W-1:0] free_page;
  logic [BUF_W:0] free_count;
  logic [CB_PAGE_W:0] need;
  logic issue;
  logic [ENT_W-1:0] ret_owner;
  logic ret_page_end;

  // release
  logic [ENTRIES-1:0] done_map;
  logic release_valid;
  logic [ENT_W-1:0] release_ent;
  logic [PAGES-1:0] held[ENTRIES];

  // bound entry of the job at the head of the prefetch order
  logic [ENTRIES-1:0] job_map;
  logic [ENT_W-1:0] job_ent;

  // stream
  logic stream;
  logic [ENT_W-1:0] stream_ent;
  logic stream_end;
  logic page_sent;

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

  assign free_unbound = release_valid && !bound_q[release_ent];

  gdr_harq_ahead_pick #(
      .ENTRIES  (ENTRIES),
      .PER_QUEUE(PER_QUEUE)
  ) u_pick (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_active_i   (flush_active_i),
      .deficit_i        (deficit_i),
      .accept_valid_i   (accept_valid_i),
      .accept_i         (accept_i),
      .accept_estimate_i(accept_estimate_i),
      .gone_valid_i     (gone_valid_i),
      .gone_jid_i       (gone_jid_i),
      .gone_estimate_i  (gone_estimate_i),
      .room_i           (open_valid),
      .bind_valid_i     (bound_now != '0),
      .bind_queue_i     (res_i.jid.queue),
      .free_valid_i     (free_unbound),
      .free_queue_i     (req_q[release_ent].jid.queue),
      .alloc_o          (alloc),
      .hint_o           (hint),
      .count_o          (queue_count)
  );

  gdr_harq_ahead_order #(
      .ENTRIES(ENTRIES)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .alloc_i    (alloc),
      .alloc_ent_i(open_ent),
      .pass_i     (pass),
      .pass_ent_i (stage_q),
      .restart_i  (page_sent || release_valid),
      .valid_o    (order_valid),
      .pop_i      (order_pop),
      .ent_o      (order_ent)
  );

  // lowest written page not yet issued
  always_comb begin
    issue_slot = '0;
    for (int slot = MAX_CB_PAGES - 1; slot >= 0; slot--) begin
      if (to_issue_q[slot]) begin
        issue_slot = CB_PAGE_W'(slot);
      end
    end
    need = '0;
    for (int slot = 0; slot < MAX_CB_PAGES; slot++) begin
      need = need + (CB_PAGE_W + 1)'(written_q[stage_q][slot]);
    end
  end

  assign fits = free_count >= (BUF_W + 1)'(need);

  // An entry that waits for an earlier write-back of its block, or for buffer pages, is set aside
  // while another entry is queued, so it never holds back the entries picked after it. One set
  // aside in the allocation step keeps its lookup and is not peeked again.
  assign pass = !discard_q[stage_q] && order_valid
             && (((state_q == ST_WAIT) && wait_i) || ((state_q == ST_ALLOC) && !fits));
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
          end else if (pass) begin
            state_q <= ST_IDLE;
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
                   && (outstanding_q[ent] == '0) && !(stream && (stream_ent == ENT_W'(ent)));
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
    logic issuing;

    assign mine = valid_q[ent] && !bound_q[ent];
    assign bound_now[ent] = bind_here;
    // An entry that has its pages and is still issuing reads is bound as well. Its stream waits
    // for each page to be issued and to land, and it never waits for pages.
    assign issuing = (stage_q == ENT_W'(ent)) && ((state_q == ST_ISSUE) || (state_q == ST_END));
    assign bind_here = mine && res_valid_i && (res_i.jid == req_q[ent].jid) && res_combine_i
               && !discard_q[ent] && (!staged_q[ent] || issuing);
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
        written_q[ent] <= '0;
      end else if (alloc && (open_ent == ENT_W'(ent))) begin
        valid_q[ent] <= 1'b1;
        staged_q[ent] <= 1'b1;
        discard_q[ent] <= 1'b0;
        bound_q[ent] <= 1'b0;
        issued_q[ent] <= 1'b0;
        sent_q[ent] <= 1'b0;
        outstanding_q[ent] <= '0;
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
        if (stream_end && (stream_ent == ENT_W'(ent))) begin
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
    end

    `GDR_ASSERT(bind_with_pages,
                bind_here |-> (issued_q[ent] || ((stage_q == ENT_W'(ent))
                                                 && ((state_q == ST_ISSUE) || (state_q == ST_END)))))
    `GDR_ASSERT(outstanding_bounded, 32'(outstanding_q[ent]) <= MAX_CB_PAGES)
    `GDR_ASSERT(held_after_release, !valid_q[ent] |-> (held[ent] == '0))
  end

  gdr_harq_ahead_buf #(
      .PAGES  (PAGES),
      .ENTRIES(ENTRIES)
  ) u_buf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_i        (issue),
      .issue_ent_i    (stage_q),
      .issue_slot_i   (issue_slot),
      .free_page_o    (free_page),
      .free_count_o   (free_count),
      .release_valid_i(release_valid),
      .release_ent_i  (release_ent),
      .ret_valid_i    (ret_valid_i),
      .ret_buf_i      (ret_buf_i),
      .ret_data_i     (ret_data_i),
      .ret_error_i    (ret_error_i),
      .ret_owner_o    (ret_owner),
      .ret_page_end_o (ret_page_end),
      .take_i         (take_i),
      .take_ent_i     (job_ent),
      .take_written_i (written_q[job_ent]),
      .stream_o       (stream),
      .stream_ent_o   (stream_ent),
      .stream_end_o   (stream_end),
      .page_sent_o    (page_sent),
      .data_valid_o   (data_valid_o),
      .data_ready_i   (data_ready_i),
      .data_o         (data_o),
      .data_error_o   (data_error_o),
      .data_last_o    (data_last_o),
      .held_o         (held),
      .pages_o        (pages_o)
  );

  // observation
  always_comb begin
    pending_o = '0;
    for (int ent = 0; ent < ENTRIES; ent++) begin
      if (valid_q[ent] && !bound_q[ent] && !discard_q[ent]
          && (outstanding_q[ent] != '0 || issued_q[ent])) begin
        pending_o[req_q[ent].jid.queue] = 1'b1;
      end
    end
  end

  // unbound entries per queue, as the count in the pick unit sees them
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

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    `GDR_ASSERT(queue_count_matches, queue_count[queue] == queue_entries[queue])
  end

  logic unused;
  assign unused = ^{res_i.ndi, res_i.harq_en, res_i.bg, res_i.zc, res_i.ncb, res_i.cb_pages};

  `GDR_ASSERT(return_expected, ret_valid_i |-> (outstanding_q[ret_owner] != '0))
  `GDR_ASSERT(take_on_bound, take_i |-> job_bound_o)
  `GDR_ASSERT(one_bound_per_job, $countones(job_map) <= 1)
  `GDR_ASSERT(peek_result_staged, peek_done_i |-> (state_q == ST_PEEK))
  `GDR_ASSERT_KNOWN(rd_valid_known, rd_valid_o)

endmodule
