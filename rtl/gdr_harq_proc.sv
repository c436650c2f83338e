`include "gdr_assert.svh"

module gdr_harq_proc
  import gdr_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = 1024,
    parameter int unsigned NUM_CTX = 16,
    localparam int unsigned CTX_W = $clog2(NUM_CTX),
    localparam int unsigned COUNT_W = HARQ_PAGE_W + 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NUM_QUEUES-1:0] flush_free_i,

    // reservation
    input  logic                        req_valid_i,
    output logic                        req_ready_o,
    input  gdr_harq_req_t               req_i,
    output logic                        rsp_valid_o,
    output gdr_harq_rsp_t               rsp_o,
    output logic                        res_busy_o,
    output logic          [QUEUE_W-1:0] res_queue_o,

    // transport block end
    input  logic         tb_valid_i,
    output logic         tb_ready_o,
    input  gdr_harq_tb_t tb_i,

    // written flags for a prefetch
    input  logic                    lookup_valid_i,
    input  logic [       CTX_W-1:0] lookup_ctx_i,
    output logic                    lookup_ready_o,
    output logic                    lookup_done_o,
    output logic [MAX_CB_PAGES-1:0] lookup_written_o,

    // job completion
    input  logic                       finish_valid_i,
    input  logic           [CTX_W-1:0] finish_ctx_i,
    input  logic                       done_space_i,
    output logic                       done_valid_o,
    output gdr_harq_done_t             done_o,

    // job table
    input  logic                                              free_valid_i,
    input  logic          [       CTX_W-1:0]                  free_ctx_i,
    input  gdr_jid_t                                          ctx_jid_i      [NUM_CTX],
    input  logic          [      PROC_W-1:0]                  ctx_proc_i     [NUM_CTX],
    input  gdr_harq_act_e                                     ctx_act_i      [NUM_CTX],
    input  logic          [   CB_PAGE_W-1:0]                  ctx_pages_i    [NUM_CTX],
    input  logic          [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] ctx_page_i     [NUM_CTX],
    input  logic          [     NUM_CTX-1:0]                  ctx_stale_i,
    input  logic          [     NUM_CTX-1:0]                  ctx_dropped_i,
    input  logic          [     NUM_CTX-1:0]                  ctx_error_i,
    input  logic          [MAX_CB_PAGES-1:0]                  ctx_written_i  [NUM_CTX],
    output logic          [     QUEUE_W-1:0]                  match_queue_o,
    output logic          [      PROC_W-1:0]                  match_proc_o,
    input  logic          [     NUM_CTX-1:0]                  match_mask_i,
    output logic                                              alloc_valid_o,
    output logic          [       CTX_W-1:0]                  alloc_ctx_o,
    output gdr_harq_act_e                                     alloc_act_o,
    output logic          [   CB_PAGE_W-1:0]                  alloc_pages_o,
    output logic                                              page_wr_valid_o,
    output logic          [   CB_PAGE_W-1:0]                  page_wr_slot_o,
    output logic          [ HARQ_PAGE_W-1:0]                  page_wr_page_o,
    output logic                                              mark_valid_o,
    output logic          [     NUM_CTX-1:0]                  mark_mask_o,
    output logic                                              mark_drop_o,
    output logic                                              release_valid_o,
    output logic          [       CTX_W-1:0]                  release_ctx_o,

    // page allocator
    output logic [    QUEUE_W-1:0] check_queue_o,
    output logic [  CB_PAGE_W-1:0] check_pages_o,
    input  logic                   check_ok_i,
    output logic                   charge_valid_o,
    output logic                   pop_o,
    input  logic                   pop_valid_i,
    input  logic [HARQ_PAGE_W-1:0] pop_page_i,
    output logic                   join_valid_o,
    output logic [    QUEUE_W-1:0] join_queue_o,
    output logic [HARQ_PAGE_W-1:0] join_head_o,
    output logic [HARQ_PAGE_W-1:0] join_tail_o,
    output logic [    COUNT_W-1:0] join_count_o,
    input  logic                   link_rd_en_i,
    input  logic [HARQ_PAGE_W-1:0] link_rd_page_i,
    output logic [HARQ_PAGE_W-1:0] link_rd_next_o,
    input  logic                   link_wr_en_i,
    input  logic [HARQ_PAGE_W-1:0] link_wr_page_i,
    input  logic [HARQ_PAGE_W-1:0] link_wr_next_i,

    // process lookup for a prefetch ahead of dispatch, the table is not changed
    input  logic                             peek_valid_i,
    output logic                             peek_ready_o,
    input  gdr_harq_req_t                    peek_i,
    output logic                             peek_page_valid_o,
    output logic                             peek_done_o,
    output logic          [MAX_CB_PAGES-1:0] peek_written_o,

    // chain detached from its process
    output logic detach_o,

    output logic [COUNT_W-1:0] chain_pages_o,
    output logic [COUNT_W-1:0] pending_pages_o
);

  localparam int unsigned ENTRIES = NUM_QUEUES * HARQ_PROCS;
  localparam int unsigned ENTRY_W = QUEUE_W + PROC_W;

  typedef struct packed {
    logic                   ndi;
    gdr_bg_e                bg;
    logic [ZC_W-1:0]        zc;
    logic [NCB_W-1:0]       ncb;
    logic [CB_PAGE_W-1:0]   cb_pages;
    logic [CB_W:0]          stored;
    logic [COUNT_W-1:0]     pages;
    logic [HARQ_PAGE_W-1:0] head;
    logic [HARQ_PAGE_W-1:0] tail;
    // cursor holds a code-block index and the last page of the block before it
    logic [CB_W:0]          cursor_cb;
    logic [HARQ_PAGE_W-1:0] cursor_page;
    gdr_jid_t               last_jid;
  } proc_entry_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FIN_DROP,
    ST_FIN_SET,
    ST_FIN_DONE,
    ST_FIN_JOIN,
    ST_JOIN,
    ST_LOOKUP,
    ST_TB_DECIDE,
    ST_FLUSH_DETACH,
    ST_RES_DECIDE,
    ST_RES_JOIN,
    ST_RES_WAIT,
    ST_RES_WALK,
    ST_RES_PREP,
    ST_RES_DIVIDE,
    ST_RES_ALLOC,
    ST_RES_DONE,
    ST_PEEK_DECIDE
  } state_e;

  state_e state_q, state_d;
  logic [CTX_W-1:0] op_ctx_q, op_ctx_d;
  logic [QUEUE_W-1:0] op_queue_q, op_queue_d;
  logic [PROC_W-1:0] op_proc_q, op_proc_d;
  proc_entry_t entry_q, entry_d;
  gdr_harq_act_e act_q, act_d;
  logic geom_q, geom_d;
  logic drop_chain_q, drop_chain_d;
  logic [COL_W-1:0] cols_q, cols_d;
  logic [ENTRIES-1:0] live_q, live_d;
  logic [NUM_QUEUES-1:0] flush_pend_q, flush_pend_d;
  logic peek_q, peek_d;
  gdr_harq_req_t peek_req_q, peek_req_d;

  logic [MAX_CB_PAGES-1:0] mask_q, mask_d;
  logic [COUNT_W-1:0] chain_pages_q, chain_pages_d;

  // process table and next-page table
  logic proc_rd_en;
  logic [ENTRY_W-1:0] proc_rd_addr;
  proc_entry_t proc_rd_data;
  logic proc_wr_en;

  // chain commands
  logic walk;
  logic walk_from_ram;
  logic [CB_W:0] walk_cb;
  logic [CB_W:0] walk_skip;
  logic [CB_PAGE_W-1:0] cmd_pages;
  logic flags;
  logic flags_set;
  logic append;
  logic chain_page_valid;
  logic [CB_PAGE_W-1:0] chain_page_slot;
  logic [HARQ_PAGE_W-1:0] chain_page;
  logic chain_done;
  logic [MAX_CB_PAGES-1:0] chain_mask;
  logic [HARQ_PAGE_W-1:0] chain_first;
  logic [HARQ_PAGE_W-1:0] chain_last;

  // detach request
  logic detach;
  logic [NUM_CTX-1:0] detach_mask;

  logic [NUM_CTX-1:0] chain_jobs;
  logic res_detach;
  logic res_live_q, res_live_d;
  logic cols_start;
  logic cols_done;
  logic [COL_W-1:0] cols_value;
  logic peek_match;
  logic flush_valid;
  logic [QUEUE_W-1:0] flush_queue;
  logic flush_proc_valid;
  logic [PROC_W-1:0] flush_proc;
  logic [HARQ_PROCS-1:0] flush_live;

  logic [ENTRY_W-1:0] op_entry;
  logic [NUM_CTX-1:0] drop_mask;
  logic [MAX_CB_PAGES-1:0] set_written;
  logic [CB_PAGE_W-1:0] op_pages;
  logic [CB_W:0] stored_now;

  assign op_entry = {op_queue_q, op_proc_q};
  // a failed job drops the jobs on its own chain, current or detached
  assign drop_mask = match_mask_i & ~(NUM_CTX'(1) << op_ctx_q)
                   & (ctx_stale_i[op_ctx_q] ? ctx_stale_i : ~ctx_stale_i);
  assign set_written = ctx_dropped_i[op_ctx_q] ? '0 : ctx_written_i[op_ctx_q];
  assign op_pages = ctx_pages_i[op_ctx_q];
  assign match_queue_o = op_queue_q;
  assign match_proc_o = op_proc_q;
  assign check_queue_o = req_i.jid.queue;
  assign check_pages_o = req_i.cb_pages;
  assign res_busy_o = !peek_q && (state_q inside {ST_RES_DECIDE, ST_RES_JOIN, ST_RES_WAIT,
                                                   ST_RES_WALK, ST_RES_PREP, ST_RES_DIVIDE,
                                                   ST_RES_ALLOC, ST_RES_DONE});
  assign res_queue_o = op_queue_q;
  assign chain_pages_o = chain_pages_q;

  // process table
  gdr_ram_1r1w #(
      .WIDTH($bits(proc_entry_t)),
      .DEPTH(ENTRIES)
  ) u_proc_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (proc_rd_en),
      .rd_addr_i(proc_rd_addr),
      .rd_data_o(proc_rd_data),
      .wr_en_i  (proc_wr_en),
      .wr_addr_i(op_entry),
      .wr_data_i(entry_q)
  );

  gdr_harq_chain #(
      .PAGE_COUNT(PAGE_COUNT),
      .NUM_CTX   (NUM_CTX)
  ) u_chain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .walk_i         (walk),
      .walk_from_ram_i(walk_from_ram),
      .walk_start_i   (walk_from_ram ? proc_rd_data.cursor_page : proc_rd_data.head),
      .walk_skip_i    (walk_skip),
      .cb_pages_i     (cmd_pages),
      .flags_i        (flags),
      .flags_set_i    (flags_set),
      .flags_pages_i  (ctx_page_i[op_ctx_q]),
      .flags_count_i  (op_pages),
      .flags_mask_i   (set_written),
      .append_i       (append),
      .append_link_i  (stored_now != '0),
      .append_tail_i  (proc_rd_data.tail),
      .pop_o          (pop_o),
      .pop_valid_i    (pop_valid_i),
      .pop_page_i     (pop_page_i),
      .page_valid_o   (chain_page_valid),
      .page_slot_o    (chain_page_slot),
      .page_o         (chain_page),
      .done_o         (chain_done),
      .mask_o         (chain_mask),
      .first_page_o   (chain_first),
      .last_page_o    (chain_last),
      .detach_i       (detach),
      .detach_queue_i (op_queue_q),
      .detach_head_i  (proc_rd_data.head),
      .detach_tail_i  (proc_rd_data.tail),
      .detach_count_i (proc_rd_data.pages),
      .detach_mask_i  (detach_mask),
      .release_valid_i(release_valid_o),
      .release_ctx_i  (release_ctx_o),
      .join_valid_o   (join_valid_o),
      .join_queue_o   (join_queue_o),
      .join_head_o    (join_head_o),
      .join_tail_o    (join_tail_o),
      .join_count_o   (join_count_o),
      .link_rd_en_i   (link_rd_en_i),
      .link_rd_page_i (link_rd_page_i),
      .link_rd_next_o (link_rd_next_o),
      .link_wr_en_i   (link_wr_en_i),
      .link_wr_page_i (link_wr_page_i),
      .link_wr_next_i (link_wr_next_i),
      .pending_pages_o(pending_pages_o)
  );

  gdr_harq_cols u_cols (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (cols_start),
      .written_i(mask_q),
      .ncb_i    (entry_q.ncb),
      .zc_i     (entry_q.zc),
      .done_o   (cols_done),
      .cols_o   (cols_value)
  );

  // flush search
  always_comb begin
    flush_valid = 1'b0;
    flush_queue = '0;
    for (int queue = NUM_QUEUES - 1; queue >= 0; queue--) begin
      if (flush_pend_q[queue]) begin
        flush_valid = 1'b1;
        flush_queue = QUEUE_W'(queue);
      end
    end
    flush_live = live_q[flush_queue*HARQ_PROCS+:HARQ_PROCS];
    flush_proc_valid = 1'b0;
    flush_proc = '0;
    for (int proc = HARQ_PROCS - 1; proc >= 0; proc--) begin
      if (flush_live[proc]) begin
        flush_proc_valid = 1'b1;
        flush_proc = PROC_W'(proc);
      end
    end
  end

  always_comb begin
    state_d = state_q;
    op_ctx_d = op_ctx_q;
    op_queue_d = op_queue_q;
    op_proc_d = op_proc_q;
    entry_d = entry_q;
    act_d = act_q;
    geom_d = geom_q;
    drop_chain_d = drop_chain_q;
    cols_d = cols_q;
    live_d = live_q;
    flush_pend_d = flush_pend_q | flush_free_i;
    mask_d = mask_q;
    chain_pages_d = chain_pages_q;
    peek_d = peek_q;
    peek_req_d = peek_req_q;

    proc_rd_en = 1'b0;
    proc_rd_addr = op_entry;
    proc_wr_en = 1'b0;
    walk = 1'b0;
    cmd_pages = proc_rd_data.cb_pages;
    flags = 1'b0;
    flags_set = 1'b0;
    append = 1'b0;

    detach = 1'b0;
    detach_mask = chain_jobs;
    cols_start = 1'b0;

    req_ready_o = 1'b0;
    rsp_valid_o = 1'b0;
    tb_ready_o = 1'b0;
    lookup_ready_o = 1'b0;
    lookup_done_o = 1'b0;
    lookup_written_o = mask_q;
    done_valid_o = 1'b0;
    alloc_valid_o = 1'b0;
    page_wr_valid_o = 1'b0;
    page_wr_slot_o = chain_page_slot;
    page_wr_page_o = chain_page;
    mark_valid_o = 1'b0;
    mark_mask_o = match_mask_i;
    mark_drop_o = 1'b0;
    release_valid_o = 1'b0;
    charge_valid_o = 1'b0;
    peek_ready_o = 1'b0;
    peek_page_valid_o = 1'b0;
    peek_done_o = 1'b0;
    peek_written_o = mask_q;

    res_live_d = res_live_q;
    stored_now = (res_live_q && (req_i.ndi == proc_rd_data.ndi)) ? proc_rd_data.stored : '0;

    unique case (state_q)
      ST_IDLE: begin
        if (finish_valid_i && done_space_i) begin
          op_ctx_d = finish_ctx_i;
          op_queue_d = ctx_jid_i[finish_ctx_i].queue;
          op_proc_d = ctx_proc_i[finish_ctx_i];
          proc_rd_addr = {ctx_jid_i[finish_ctx_i].queue, ctx_proc_i[finish_ctx_i]};
          if (ctx_error_i[finish_ctx_i]) begin
            state_d = ST_FIN_DROP;
            drop_chain_d = !ctx_stale_i[finish_ctx_i] && live_q[proc_rd_addr];
            proc_rd_en = 1'b1;
          end else begin
            flags = 1'b1;
            flags_set = 1'b1;
            state_d = ST_FIN_SET;
          end
        end else if (lookup_valid_i) begin
          lookup_ready_o = 1'b1;
          op_ctx_d = lookup_ctx_i;
          flags = 1'b1;
          state_d = ST_LOOKUP;
        end else if (tb_valid_i) begin
          op_queue_d = tb_i.jid.queue;
          op_proc_d = tb_i.proc;
          proc_rd_addr = {tb_i.jid.queue, tb_i.proc};
          if (tb_i.crc_ok && live_q[proc_rd_addr]) begin
            proc_rd_en = 1'b1;
            state_d = ST_TB_DECIDE;
          end else begin
            tb_ready_o = 1'b1;
          end
        end else if (flush_valid) begin
          if (flush_proc_valid) begin
            op_queue_d = flush_queue;
            op_proc_d = flush_proc;
            proc_rd_addr = {flush_queue, flush_proc};
            proc_rd_en = 1'b1;
            state_d = ST_FLUSH_DETACH;
          end else begin
            flush_pend_d[flush_queue] = flush_free_i[flush_queue];
          end
        end else if (req_valid_i && free_valid_i && !flush_pend_q[req_i.jid.queue]) begin
          peek_d = 1'b0;
          op_ctx_d = free_ctx_i;
          op_queue_d = req_i.jid.queue;
          op_proc_d = req_i.proc;
          proc_rd_addr = {req_i.jid.queue, req_i.proc};
          proc_rd_en = 1'b1;
          res_live_d = live_q[proc_rd_addr];
          state_d = ST_RES_DECIDE;
        end else if (peek_valid_i) begin
          peek_ready_o = 1'b1;
          peek_d = 1'b1;
          peek_req_d = peek_i;
          op_queue_d = peek_i.jid.queue;
          op_proc_d = peek_i.proc;
          proc_rd_addr = {peek_i.jid.queue, peek_i.proc};
          proc_rd_en = 1'b1;
          state_d = ST_PEEK_DECIDE;
        end
      end

      // failed access: drop the chain and everything that would combine with it
      ST_FIN_DROP: begin
        mark_valid_o = 1'b1;
        mark_mask_o  = drop_mask;
        mark_drop_o  = 1'b1;
        if (drop_chain_q) begin
          detach = 1'b1;
          detach_mask = drop_mask;
          live_d[op_entry] = 1'b0;
        end
        state_d = ST_FIN_DONE;
      end

      // the chain unit sets the written flags of the pages the job wrote
      ST_FIN_SET: begin
        if (chain_done) begin
          state_d = ST_FIN_DONE;
        end
      end

      ST_FIN_DONE: begin
        done_valid_o = 1'b1;
        release_valid_o = 1'b1;
        state_d = ST_FIN_JOIN;
      end

      // a parked chain whose last job this was is joined to the free list now
      ST_FIN_JOIN: begin
        state_d = ST_IDLE;
      end

      // the chain detached in the cycle before is joined now, ahead of the next operation
      ST_JOIN: begin
        state_d = ST_IDLE;
      end

      ST_LOOKUP: begin
        if (chain_done) begin
          lookup_done_o = 1'b1;
          lookup_written_o = chain_mask;
          state_d = ST_IDLE;
        end
      end

      // free on a crc pass unless a later job was admitted
      ST_TB_DECIDE: begin
        tb_ready_o = 1'b1;
        state_d = ST_IDLE;
        if (proc_rd_data.last_jid == tb_i.jid) begin
          detach = 1'b1;
          mark_valid_o = 1'b1;
          live_d[op_entry] = 1'b0;
          state_d = ST_JOIN;
        end
      end

      ST_FLUSH_DETACH: begin
        detach = 1'b1;
        mark_valid_o = 1'b1;
        mark_drop_o = 1'b1;
        live_d[op_entry] = 1'b0;
        state_d = ST_JOIN;
      end

      ST_RES_DECIDE: begin
        entry_d = proc_rd_data;
        if (!res_live_q || (req_i.ndi != proc_rd_data.ndi)) begin
          entry_d = '0;
          entry_d.bg = req_i.bg;
          entry_d.zc = req_i.zc;
          entry_d.ncb = req_i.ncb;
          entry_d.cb_pages = req_i.cb_pages;
        end
        entry_d.ndi = req_i.ndi;
        entry_d.last_jid = req_i.jid;
        act_d = HARQ_NONE;
        geom_d = 1'b0;
        cols_d = '0;
        mask_d = '0;

        // New data flushes the process. The chain is joined in the next cycle, and the decision is
        // taken again once the registered quota check has seen its pages.
        if (res_detach) begin
          detach = 1'b1;
          mark_valid_o = 1'b1;
          live_d[op_entry] = 1'b0;
          res_live_d = 1'b0;
          state_d = ST_RES_JOIN;
        end else if (!req_i.harq_en) begin
          state_d = ST_RES_DONE;
        end else if (stored_now != '0 && ((proc_rd_data.bg != req_i.bg)
                     || (proc_rd_data.zc != req_i.zc) || (proc_rd_data.ncb != req_i.ncb))) begin
          geom_d  = 1'b1;
          state_d = ST_RES_DONE;
        end else if ((CB_W + 1)'(req_i.cb_index) < stored_now) begin
          act_d   = HARQ_COMBINE;
          walk    = 1'b1;
          state_d = ST_RES_WALK;
        end else if ((CB_W + 1)'(req_i.cb_index) == stored_now && check_ok_i) begin
          act_d = HARQ_APPEND;
          charge_valid_o = 1'b1;
          append = 1'b1;
          cmd_pages = req_i.cb_pages;
          state_d = ST_RES_ALLOC;
        end else begin
          state_d = ST_RES_DONE;
        end
      end

      ST_RES_JOIN: begin
        state_d = ST_RES_WAIT;
      end

      ST_RES_WAIT: begin
        state_d = ST_RES_DECIDE;
      end

      // the chain unit walks to the code block and collects its pages
      ST_RES_WALK: begin
        page_wr_valid_o   = chain_page_valid && !peek_q;
        peek_page_valid_o = chain_page_valid && peek_q;
        if (chain_done) begin
          mask_d = chain_mask;
          if (peek_q) begin
            peek_done_o = 1'b1;
            peek_written_o = chain_mask;
            state_d = ST_IDLE;
          end else begin
            entry_d.cursor_cb = (CB_W + 1)'(req_i.cb_index) + 1'b1;
            entry_d.cursor_page = chain_last;
            state_d = ST_RES_PREP;
          end
        end
      end

      ST_RES_PREP: begin
        cols_start = (mask_q != '0);
        state_d = (mask_q == '0) ? ST_RES_DONE : ST_RES_DIVIDE;
      end

      ST_RES_DIVIDE: begin
        if (cols_done) begin
          cols_d  = cols_value;
          state_d = ST_RES_DONE;
        end
      end

      // walk to the code block without changing the entry; a job that would not combine gets an
      // empty mask
      ST_PEEK_DECIDE: begin
        entry_d = proc_rd_data;
        mask_d  = '0;
        if (peek_match) begin
          walk = 1'b1;
          state_d = ST_RES_WALK;
        end else begin
          peek_done_o = 1'b1;
          peek_written_o = '0;
          state_d = ST_IDLE;
        end
      end

      // the chain unit links the new pages behind the tail
      ST_RES_ALLOC: begin
        page_wr_valid_o = chain_page_valid;
        if (chain_done) begin
          if (entry_q.stored == '0) begin
            entry_d.head = chain_first;
          end
          entry_d.tail = chain_last;
          entry_d.stored = entry_q.stored + 1'b1;
          entry_d.pages = entry_q.pages + COUNT_W'(req_i.cb_pages);
          entry_d.cursor_cb = (CB_W + 1)'(req_i.cb_index) + 1'b1;
          entry_d.cursor_page = chain_last;
          state_d = ST_RES_DONE;
        end
      end

      ST_RES_DONE: begin
        if (req_i.harq_en && !geom_q) begin
          proc_wr_en = 1'b1;
          live_d[op_entry] = (entry_q.stored != '0);
        end
        alloc_valid_o = !geom_q;
        rsp_valid_o = 1'b1;
        req_ready_o = 1'b1;
        state_d = ST_IDLE;
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    if (pop_o) begin
      chain_pages_d = chain_pages_d + 1'b1;
    end
    if (detach) begin
      chain_pages_d = chain_pages_d - proc_rd_data.pages;
    end
  end

  // jobs reserved on the current chain; those of a detached chain are stale
  assign chain_jobs = match_mask_i & ~ctx_stale_i;
  assign res_detach = req_i.harq_en && res_live_q && (req_i.ndi != proc_rd_data.ndi);

  // a walk starts at the cursor when the code block lies at or beyond it
  assign walk_cb = (CB_W + 1)'(peek_q ? peek_req_q.cb_index : req_i.cb_index);
  assign walk_from_ram = (proc_rd_data.cursor_cb != '0) && (walk_cb >= proc_rd_data.cursor_cb);
  assign walk_skip = walk_from_ram ? walk_cb - proc_rd_data.cursor_cb : walk_cb;

  assign detach_o = detach;

  // a prefetch ahead of dispatch reads only a live process that would combine
  assign peek_match = peek_req_q.harq_en && live_q[op_entry] && (peek_req_q.ndi == proc_rd_data.ndi)
                   && (proc_rd_data.bg == peek_req_q.bg) && (proc_rd_data.zc == peek_req_q.zc)
                   && (proc_rd_data.ncb == peek_req_q.ncb)
                   && ((CB_W + 1)'(peek_req_q.cb_index) < proc_rd_data.stored);

  // response and context fields
  assign rsp_o = '{act: act_q, geom_error: geom_q, stored_cols: cols_q};
  assign alloc_ctx_o = op_ctx_q;
  assign alloc_act_o = act_q;
  assign alloc_pages_o = (act_q == HARQ_NONE) ? '0 : req_i.cb_pages;
  assign release_ctx_o = op_ctx_q;
  assign done_o.jid = ctx_jid_i[op_ctx_q];
  assign done_o.error = ctx_error_i[op_ctx_q];
  assign done_o.stored = (ctx_written_i[op_ctx_q] != '0) && !ctx_error_i[op_ctx_q]
                      && !ctx_dropped_i[op_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      op_ctx_q <= '0;
      op_queue_q <= '0;
      op_proc_q <= '0;
      act_q <= HARQ_NONE;
      geom_q <= 1'b0;
      drop_chain_q <= 1'b0;
      cols_q <= '0;
      live_q <= '0;
      flush_pend_q <= '0;
      mask_q <= '0;
      chain_pages_q <= '0;
      peek_q <= 1'b0;
      res_live_q <= 1'b0;
    end else begin
      state_q <= state_d;
      op_ctx_q <= op_ctx_d;
      op_queue_q <= op_queue_d;
      op_proc_q <= op_proc_d;
      act_q <= act_d;
      geom_q <= geom_d;
      drop_chain_q <= drop_chain_d;
      cols_q <= cols_d;
      live_q <= live_d;
      flush_pend_q <= flush_pend_d;
      mask_q <= mask_d;
      chain_pages_q <= chain_pages_d;
      peek_q <= peek_d;
      res_live_q <= res_live_d;
    end
  end

  // working data, meaningful only in the states that load it
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
    peek_req_q <= peek_req_d;
  end

  `GDR_ASSERT_HOLD(req_hold, req_valid_i, req_ready_o, req_i)
  `GDR_ASSERT_HOLD(tb_hold, tb_valid_i, tb_ready_o, tb_i)
  `GDR_ASSERT(
      peek_no_side_effects,
      (peek_q && (state_q inside {ST_PEEK_DECIDE, ST_RES_WALK})) |-> !(proc_wr_en || detach || pop_o || page_wr_valid_o))
  `GDR_ASSERT(
      pages_in_range,
      (state_q == ST_RES_DECIDE && req_i.harq_en) |-> (req_i.cb_pages != '0 && 32'(req_i.cb_pages) <= MAX_CB_PAGES))
  `GDR_ASSERT(
      append_same_geometry,
      (state_q == ST_RES_ALLOC && entry_q.stored != '0) |-> (req_i.cb_pages == entry_q.cb_pages))
  `GDR_ASSERT(pop_in_alloc, pop_valid_i |-> (state_q == ST_RES_ALLOC))
  `GDR_ASSERT(walk_within_chain, walk |-> (walk_cb < proc_rd_data.stored))
  `GDR_ASSERT(
      drop_mask_on_chain,
      (state_q == ST_FIN_DROP && drop_chain_q) |-> (drop_mask == (chain_jobs & ~(NUM_CTX'(1) << op_ctx_q))))
  `GDR_ASSERT(lookup_from_combine, (state_q == ST_LOOKUP) |-> (ctx_act_i[op_ctx_q] == HARQ_COMBINE))
  `GDR_ASSERT_KNOWN(state_known, state_q)

endmodule
