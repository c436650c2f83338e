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
    output logic                   push_valid_o,
    output logic [HARQ_PAGE_W-1:0] push_page_o,
    output logic [    QUEUE_W-1:0] push_queue_o,

    output logic [COUNT_W-1:0] chain_pages_o,
    output logic [COUNT_W-1:0] pending_pages_o
);

  localparam int unsigned ENTRIES = NUM_QUEUES * HARQ_PROCS;
  localparam int unsigned ENTRY_W = QUEUE_W + PROC_W;
  // one detached chain per process with jobs in flight, plus the one being detached
  localparam int unsigned SLOTS = NUM_CTX + 1;
  localparam int unsigned PARK_W = $clog2(SLOTS);
  localparam int unsigned PAGE_AW = $clog2(PAGE_COUNT);
  localparam int unsigned STEP_W = 3;
  localparam int unsigned QUOT_BITS = 7;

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

  typedef struct packed {
    logic                   written;
    logic [HARQ_PAGE_W-1:0] next;
  } link_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FREE,
    ST_FIN_DROP,
    ST_FIN_SET,
    ST_FIN_DONE,
    ST_LOOKUP,
    ST_TB_DECIDE,
    ST_FLUSH_DETACH,
    ST_RES_DECIDE,
    ST_RES_WALK,
    ST_RES_DRAIN,
    ST_RES_PREP,
    ST_RES_DIVIDE,
    ST_RES_ALLOC,
    ST_RES_ALLOC_END,
    ST_RES_DONE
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

  // walk
  logic [HARQ_PAGE_W-1:0] ptr_q, ptr_d;
  logic from_ram_q, from_ram_d;
  logic [CB_W:0] skip_q, skip_d;
  logic [CB_PAGE_W-1:0] in_block_q, in_block_d;
  logic [CB_PAGE_W-1:0] slot_q, slot_d;
  logic collect_q, collect_d;
  logic [MAX_CB_PAGES-1:0] mask_q, mask_d;
  logic [COUNT_W-1:0] count_q, count_d;
  logic [PARK_W-1:0] free_slot_q, free_slot_d;

  // stored column division
  logic [NCB_W-1:0] rem_q, rem_d;
  logic [QUOT_BITS-1:0] quot_q, quot_d;
  logic [STEP_W-1:0] step_q, step_d;

  // detached chains waiting for their jobs
  logic [SLOTS-1:0] slot_valid_q, slot_valid_d;
  logic [QUEUE_W-1:0] slot_queue_q[SLOTS], slot_queue_d[SLOTS];
  logic [PROC_W-1:0] slot_proc_q[SLOTS], slot_proc_d[SLOTS];
  logic [HARQ_PAGE_W-1:0] slot_head_q[SLOTS], slot_head_d[SLOTS];
  logic [COUNT_W-1:0] slot_count_q[SLOTS], slot_count_d[SLOTS];
  logic [NUM_CTX-1:0] slot_mask_q[SLOTS], slot_mask_d[SLOTS];

  logic [COUNT_W-1:0] chain_pages_q, chain_pages_d;
  logic [COUNT_W-1:0] pending_pages_q, pending_pages_d;

  // rams
  logic proc_rd_en;
  logic [ENTRY_W-1:0] proc_rd_addr;
  proc_entry_t proc_rd_data;
  logic proc_wr_en;
  logic next_rd_en;
  logic [HARQ_PAGE_W-1:0] next_rd_addr;
  link_t next_rd_data;
  logic next_wr_en;
  logic [HARQ_PAGE_W-1:0] next_wr_addr;
  link_t next_wr_data;

  // detach request
  logic detach;
  logic [HARQ_PAGE_W-1:0] detach_head;
  logic [HARQ_PAGE_W-1:0] detach_tail;
  logic [COUNT_W-1:0] detach_count;
  logic [NUM_CTX-1:0] detach_mask;

  logic free_pick_valid;
  logic [PARK_W-1:0] free_pick;
  logic merge_valid;
  logic [PARK_W-1:0] merge_slot;
  logic open_valid;
  logic [PARK_W-1:0] open_slot;
  logic flush_valid;
  logic [QUEUE_W-1:0] flush_queue;
  logic flush_proc_valid;
  logic [PROC_W-1:0] flush_proc;
  logic [HARQ_PROCS-1:0] flush_live;

  logic [ENTRY_W-1:0] op_entry;
  logic [NUM_CTX-1:0] drop_mask;
  logic [MAX_CB_PAGES-1:0] set_written;
  logic [CB_PAGE_W-1:0] op_pages;
  logic [HARQ_PAGE_W-1:0] walk_page;
  logic [CB_W:0] stored_now;
  logic [NCB_W:0] page_end;
  logic [NCB_W-1:0] last_pos;
  logic [NCB_W+QUOT_BITS-1:0] trial;
  logic [CB_PAGE_W-1:0] top_page;

  assign op_entry = {op_queue_q, op_proc_q};
  // a failed job drops the jobs on its own chain, current or detached
  assign drop_mask = match_mask_i & ~(NUM_CTX'(1) << op_ctx_q)
                   & (ctx_stale_i[op_ctx_q] ? ctx_stale_i : ~ctx_stale_i);
  assign set_written = ctx_dropped_i[op_ctx_q] ? '0 : ctx_written_i[op_ctx_q];
  assign op_pages = ctx_pages_i[op_ctx_q];
  assign walk_page = from_ram_q ? next_rd_data.next : ptr_q;
  assign match_queue_o = op_queue_q;
  assign match_proc_o = op_proc_q;
  assign check_queue_o = req_i.jid.queue;
  assign check_pages_o = req_i.cb_pages;
  assign res_busy_o = (state_q inside {ST_RES_DECIDE, ST_RES_WALK, ST_RES_DRAIN, ST_RES_PREP,
                                       ST_RES_DIVIDE, ST_RES_ALLOC, ST_RES_ALLOC_END,
                                       ST_RES_DONE});
  assign res_queue_o = op_queue_q;
  assign chain_pages_o = chain_pages_q;
  assign pending_pages_o = pending_pages_q;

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

  // next page and written flag of every page
  gdr_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(PAGE_COUNT)
  ) u_next_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (next_rd_en),
      .rd_addr_i(next_rd_addr[PAGE_AW-1:0]),
      .rd_data_o(next_rd_data),
      .wr_en_i  (next_wr_en),
      .wr_addr_i(next_wr_addr[PAGE_AW-1:0]),
      .wr_data_i(next_wr_data)
  );

  // slot search
  always_comb begin
    free_pick_valid = 1'b0;
    free_pick = '0;
    merge_valid = 1'b0;
    merge_slot = '0;
    open_valid = 1'b0;
    open_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (slot_valid_q[slot] && (slot_mask_q[slot] == '0)) begin
        free_pick_valid = 1'b1;
        free_pick = PARK_W'(slot);
      end
      if (slot_valid_q[slot] && (slot_queue_q[slot] == op_queue_q)
          && (slot_proc_q[slot] == op_proc_q)) begin
        merge_valid = 1'b1;
        merge_slot  = PARK_W'(slot);
      end
      if (!slot_valid_q[slot]) begin
        open_valid = 1'b1;
        open_slot  = PARK_W'(slot);
      end
    end
  end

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

  // column of the last stored position
  always_comb begin
    top_page = '0;
    for (int page = 0; page < MAX_CB_PAGES; page++) begin
      if (mask_q[page]) begin
        top_page = CB_PAGE_W'(page);
      end
    end
    page_end = (NCB_W + 1)'(top_page + 1'b1) * (NCB_W + 1)'(HARQ_PAGE_LLRS);
    last_pos = (page_end > (NCB_W + 1)'(entry_q.ncb)) ? entry_q.ncb - 1'b1
                                                        : NCB_W'(page_end - 1'b1);
    trial = (NCB_W + QUOT_BITS)'(entry_q.zc) << step_q;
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
    ptr_d = ptr_q;
    from_ram_d = from_ram_q;
    skip_d = skip_q;
    in_block_d = in_block_q;
    slot_d = slot_q;
    collect_d = collect_q;
    mask_d = mask_q;
    count_d = count_q;
    free_slot_d = free_slot_q;
    rem_d = rem_q;
    quot_d = quot_q;
    step_d = step_q;
    slot_valid_d = slot_valid_q;
    slot_queue_d = slot_queue_q;
    slot_proc_d = slot_proc_q;
    slot_head_d = slot_head_q;
    slot_count_d = slot_count_q;
    slot_mask_d = slot_mask_q;
    chain_pages_d = chain_pages_q;
    pending_pages_d = pending_pages_q;

    proc_rd_en = 1'b0;
    proc_rd_addr = op_entry;
    proc_wr_en = 1'b0;
    next_rd_en = 1'b0;
    next_rd_addr = walk_page;
    next_wr_en = 1'b0;
    next_wr_addr = '0;
    next_wr_data = '0;

    detach = 1'b0;
    detach_head = proc_rd_data.head;
    detach_tail = proc_rd_data.tail;
    detach_count = proc_rd_data.pages;
    detach_mask = match_mask_i;

    req_ready_o = 1'b0;
    rsp_valid_o = 1'b0;
    tb_ready_o = 1'b0;
    lookup_ready_o = 1'b0;
    lookup_done_o = 1'b0;
    lookup_written_o = mask_q;
    done_valid_o = 1'b0;
    alloc_valid_o = 1'b0;
    page_wr_valid_o = 1'b0;
    page_wr_slot_o = slot_q;
    page_wr_page_o = walk_page;
    mark_valid_o = 1'b0;
    mark_mask_o = match_mask_i;
    mark_drop_o = 1'b0;
    release_valid_o = 1'b0;
    charge_valid_o = 1'b0;
    pop_o = 1'b0;
    push_valid_o = 1'b0;
    push_page_o = walk_page;
    push_queue_o = op_queue_q;

    stored_now = (live_q[op_entry] && (req_i.ndi == proc_rd_data.ndi)) ? proc_rd_data.stored : '0;

    unique case (state_q)
      ST_IDLE: begin
        if (free_pick_valid) begin
          state_d = ST_FREE;
          free_slot_d = free_pick;
          ptr_d = slot_head_q[free_pick];
          from_ram_d = 1'b0;
          count_d = slot_count_q[free_pick];
          op_queue_d = slot_queue_q[free_pick];
        end else if (finish_valid_i && done_space_i) begin
          op_ctx_d = finish_ctx_i;
          op_queue_d = ctx_jid_i[finish_ctx_i].queue;
          op_proc_d = ctx_proc_i[finish_ctx_i];
          proc_rd_addr = {ctx_jid_i[finish_ctx_i].queue, ctx_proc_i[finish_ctx_i]};
          slot_d = '0;
          if (ctx_error_i[finish_ctx_i]) begin
            state_d = ST_FIN_DROP;
            drop_chain_d = !ctx_stale_i[finish_ctx_i] && live_q[proc_rd_addr];
            proc_rd_en = 1'b1;
          end else begin
            state_d = ST_FIN_SET;
          end
        end else if (lookup_valid_i) begin
          lookup_ready_o = 1'b1;
          op_ctx_d = lookup_ctx_i;
          slot_d = '0;
          mask_d = '0;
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
        end else if (req_valid_i && free_valid_i) begin
          op_ctx_d = free_ctx_i;
          op_queue_d = req_i.jid.queue;
          op_proc_d = req_i.proc;
          proc_rd_addr = {req_i.jid.queue, req_i.proc};
          proc_rd_en = 1'b1;
          state_d = ST_RES_DECIDE;
        end
      end

      // detached chain back onto the free list, one page per cycle
      ST_FREE: begin
        push_valid_o = 1'b1;
        next_rd_en = 1'b1;
        ptr_d = walk_page;
        from_ram_d = 1'b1;
        count_d = count_q - 1'b1;
        pending_pages_d = pending_pages_q - 1'b1;
        if (count_q == COUNT_W'(1)) begin
          slot_valid_d[free_slot_q] = 1'b0;
          state_d = ST_IDLE;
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

      // set written flags, read-modify-write one page per cycle
      ST_FIN_SET: begin
        if (slot_q < op_pages && set_written[slot_q]) begin
          next_rd_en   = 1'b1;
          next_rd_addr = ctx_page_i[op_ctx_q][slot_q];
        end
        if (slot_q != '0 && set_written[slot_q-1'b1]) begin
          next_wr_en   = 1'b1;
          next_wr_addr = ctx_page_i[op_ctx_q][slot_q-1'b1];
          next_wr_data = '{written: 1'b1, next: next_rd_data.next};
        end
        slot_d = slot_q + 1'b1;
        if (slot_q == op_pages) begin
          state_d = ST_FIN_DONE;
        end
      end

      ST_FIN_DONE: begin
        done_valid_o = 1'b1;
        release_valid_o = 1'b1;
        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_mask_d[slot][op_ctx_q] = 1'b0;
        end
        state_d = ST_IDLE;
      end

      ST_LOOKUP: begin
        if (slot_q < op_pages) begin
          next_rd_en   = 1'b1;
          next_rd_addr = ctx_page_i[op_ctx_q][slot_q];
        end
        if (slot_q != '0) begin
          mask_d[slot_q-1'b1] = next_rd_data.written;
        end
        slot_d = slot_q + 1'b1;
        if (slot_q == op_pages) begin
          lookup_done_o = 1'b1;
          lookup_written_o = mask_d;
          state_d = ST_IDLE;
        end
      end

      // free on a crc pass unless a later job was admitted
      ST_TB_DECIDE: begin
        tb_ready_o = 1'b1;
        if (proc_rd_data.last_jid == tb_i.jid) begin
          detach = 1'b1;
          mark_valid_o = 1'b1;
          live_d[op_entry] = 1'b0;
        end
        state_d = ST_IDLE;
      end

      ST_FLUSH_DETACH: begin
        detach = 1'b1;
        mark_valid_o = 1'b1;
        mark_drop_o = 1'b1;
        live_d[op_entry] = 1'b0;
        state_d = ST_IDLE;
      end

      ST_RES_DECIDE: begin
        entry_d = proc_rd_data;
        if (!live_q[op_entry] || (req_i.ndi != proc_rd_data.ndi)) begin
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
        slot_d = '0;
        mask_d = '0;
        collect_d = 1'b0;
        in_block_d = '0;

        // new data flushes the process
        if (req_i.harq_en && live_q[op_entry] && (req_i.ndi != proc_rd_data.ndi)) begin
          detach = 1'b1;
          mark_valid_o = 1'b1;
          live_d[op_entry] = 1'b0;
        end

        if (!req_i.harq_en) begin
          state_d = ST_RES_DONE;
        end else if (stored_now != '0 && ((proc_rd_data.bg != req_i.bg)
                     || (proc_rd_data.zc != req_i.zc) || (proc_rd_data.ncb != req_i.ncb))) begin
          geom_d  = 1'b1;
          state_d = ST_RES_DONE;
        end else if ((CB_W + 1)'(req_i.cb_index) < stored_now) begin
          act_d   = HARQ_COMBINE;
          state_d = ST_RES_WALK;
          if (proc_rd_data.cursor_cb != '0
              && (CB_W + 1)'(req_i.cb_index) >= proc_rd_data.cursor_cb) begin
            next_rd_en = 1'b1;
            next_rd_addr = proc_rd_data.cursor_page;
            from_ram_d = 1'b1;
            skip_d = (CB_W + 1)'(req_i.cb_index) - proc_rd_data.cursor_cb;
          end else begin
            ptr_d = proc_rd_data.head;
            from_ram_d = 1'b0;
            skip_d = (CB_W + 1)'(req_i.cb_index);
          end
        end else if ((CB_W + 1)'(req_i.cb_index) == stored_now && check_ok_i) begin
          act_d = HARQ_APPEND;
          charge_valid_o = 1'b1;
          pop_o = 1'b1;
          chain_pages_d = chain_pages_q + 1'b1;
          if (stored_now != '0) begin
            next_rd_en   = 1'b1;
            next_rd_addr = proc_rd_data.tail;
          end
          state_d = ST_RES_ALLOC;
        end else begin
          state_d = ST_RES_DONE;
        end
      end

      // skip to the code block, then collect its pages
      ST_RES_WALK: begin
        next_rd_en = 1'b1;
        ptr_d = walk_page;
        from_ram_d = 1'b1;
        if (collect_q) begin
          mask_d[slot_q-1'b1] = next_rd_data.written;
        end
        if (skip_q == '0) begin
          page_wr_valid_o = 1'b1;
          collect_d = 1'b1;
          slot_d = slot_q + 1'b1;
          if (slot_q == entry_q.cb_pages - 1'b1) begin
            state_d = ST_RES_DRAIN;
          end
        end else begin
          collect_d = 1'b0;
          if (in_block_q == entry_q.cb_pages - 1'b1) begin
            in_block_d = '0;
            skip_d = skip_q - 1'b1;
          end else begin
            in_block_d = in_block_q + 1'b1;
          end
        end
      end

      ST_RES_DRAIN: begin
        mask_d[slot_q-1'b1] = next_rd_data.written;
        entry_d.cursor_cb = (CB_W + 1)'(req_i.cb_index) + 1'b1;
        entry_d.cursor_page = ptr_q;
        state_d = ST_RES_PREP;
      end

      ST_RES_PREP: begin
        rem_d   = last_pos;
        quot_d  = '0;
        step_d  = STEP_W'(QUOT_BITS - 1);
        state_d = (mask_q == '0) ? ST_RES_DONE : ST_RES_DIVIDE;
      end

      // restoring division by zc
      ST_RES_DIVIDE: begin
        if ((NCB_W + QUOT_BITS)'(rem_q) >= trial) begin
          rem_d = rem_q - NCB_W'(trial);
          quot_d[step_q] = 1'b1;
        end
        step_d = step_q - 1'b1;
        if (step_q == '0) begin
          cols_d  = COL_W'(quot_d) + COL_W'(2);
          state_d = ST_RES_DONE;
        end
      end

      // link new pages behind the tail with their written flags clear
      ST_RES_ALLOC: begin
        page_wr_valid_o = 1'b1;
        page_wr_page_o = pop_page_i;
        ptr_d = pop_page_i;
        if (slot_q == '0) begin
          if (entry_q.stored != '0) begin
            next_wr_en   = 1'b1;
            next_wr_addr = entry_q.tail;
            next_wr_data = '{written: next_rd_data.written, next: pop_page_i};
          end else begin
            entry_d.head = pop_page_i;
          end
        end else begin
          next_wr_en   = 1'b1;
          next_wr_addr = ptr_q;
          next_wr_data = '{written: 1'b0, next: pop_page_i};
        end
        slot_d = slot_q + 1'b1;
        if (slot_q + 1'b1 < req_i.cb_pages) begin
          pop_o = 1'b1;
          chain_pages_d = chain_pages_q + 1'b1;
        end else begin
          state_d = ST_RES_ALLOC_END;
        end
      end

      ST_RES_ALLOC_END: begin
        next_wr_en = 1'b1;
        next_wr_addr = ptr_q;
        next_wr_data = '{written: 1'b0, next: ptr_q};
        entry_d.tail = ptr_q;
        entry_d.stored = entry_q.stored + 1'b1;
        entry_d.pages = entry_q.pages + COUNT_W'(req_i.cb_pages);
        entry_d.cursor_cb = (CB_W + 1)'(req_i.cb_index) + 1'b1;
        entry_d.cursor_page = ptr_q;
        state_d = ST_RES_DONE;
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

    // park the chain until the jobs that use it are done; a second chain of the same
    // process is linked in front of the parked one
    if (detach) begin
      chain_pages_d   = chain_pages_d - detach_count;
      pending_pages_d = pending_pages_d + detach_count;
      if (merge_valid) begin
        next_wr_en = 1'b1;
        next_wr_addr = detach_tail;
        next_wr_data = '{written: 1'b0, next: slot_head_q[merge_slot]};
        slot_head_d[merge_slot] = detach_head;
        slot_count_d[merge_slot] = slot_count_q[merge_slot] + detach_count;
        slot_mask_d[merge_slot] = slot_mask_q[merge_slot] | detach_mask;
      end else begin
        slot_valid_d[open_slot] = 1'b1;
        slot_queue_d[open_slot] = op_queue_q;
        slot_proc_d[open_slot]  = op_proc_q;
        slot_head_d[open_slot]  = detach_head;
        slot_count_d[open_slot] = detach_count;
        slot_mask_d[open_slot]  = detach_mask;
      end
    end
  end

  // response and context fields
  assign rsp_o = '{act: act_q, geom_error: geom_q, stored_cols: cols_q};
  assign alloc_ctx_o = op_ctx_q;
  assign alloc_act_o = act_q;
  assign alloc_pages_o = (act_q == HARQ_NONE) ? '0 : req_i.cb_pages;
  assign release_ctx_o = op_ctx_q;
  assign done_o = '{
          jid: ctx_jid_i[op_ctx_q],
          error: ctx_error_i[op_ctx_q],
          stored:
          (
          ctx_written_i[op_ctx_q] != '0
          ) && !
          ctx_error_i[op_ctx_q]
          && !
          ctx_dropped_i[op_ctx_q]
      };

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
      from_ram_q <= 1'b0;
      skip_q <= '0;
      in_block_q <= '0;
      slot_q <= '0;
      collect_q <= 1'b0;
      mask_q <= '0;
      count_q <= '0;
      free_slot_q <= '0;
      step_q <= '0;
      slot_valid_q <= '0;
      chain_pages_q <= '0;
      pending_pages_q <= '0;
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
      from_ram_q <= from_ram_d;
      skip_q <= skip_d;
      in_block_q <= in_block_d;
      slot_q <= slot_d;
      collect_q <= collect_d;
      mask_q <= mask_d;
      count_q <= count_d;
      free_slot_q <= free_slot_d;
      step_q <= step_d;
      slot_valid_q <= slot_valid_d;
      chain_pages_q <= chain_pages_d;
      pending_pages_q <= pending_pages_d;
    end
  end

  // working data, meaningful only in the states that load it
  always_ff @(posedge clk_i) begin
    entry_q <= entry_d;
    ptr_q <= ptr_d;
    rem_q <= rem_d;
    quot_q <= quot_d;
    slot_queue_q <= slot_queue_d;
    slot_proc_q <= slot_proc_d;
    slot_head_q <= slot_head_d;
    slot_count_q <= slot_count_d;
    slot_mask_q <= slot_mask_d;
  end

  `GDR_ASSERT_HOLD(req_hold, req_valid_i, req_ready_o, req_i)
  `GDR_ASSERT_HOLD(tb_hold, tb_valid_i, tb_ready_o, tb_i)
  `GDR_ASSERT(slot_available, detach |-> (merge_valid || open_valid))
  `GDR_ASSERT(detach_not_empty, detach |-> (detach_count != '0))
  `GDR_ASSERT(
      pages_in_range,
      (state_q == ST_RES_DECIDE && req_i.harq_en) |-> (req_i.cb_pages != '0 && 32'(req_i.cb_pages) <= MAX_CB_PAGES))
  `GDR_ASSERT(
      append_same_geometry,
      (state_q == ST_RES_ALLOC && entry_q.stored != '0) |-> (req_i.cb_pages == entry_q.cb_pages))
  `GDR_ASSERT(pop_in_alloc, pop_valid_i |-> (state_q == ST_RES_ALLOC))
  `GDR_ASSERT(walk_within_chain, (state_q == ST_RES_WALK) |-> (skip_q < entry_q.stored))
  `GDR_ASSERT(free_walk_bounded, (state_q == ST_FREE) |-> (count_q != '0))
  `GDR_ASSERT(lookup_from_combine, (state_q == ST_LOOKUP) |-> (ctx_act_i[op_ctx_q] == HARQ_COMBINE))
  `GDR_ASSERT(next_rd_in_range, next_rd_en |-> (32'(next_rd_addr) < PAGE_COUNT))
  `GDR_ASSERT(next_wr_in_range, next_wr_en |-> (32'(next_wr_addr) < PAGE_COUNT))
  `GDR_ASSERT_KNOWN(state_known, state_q)

endmodule
