`include "gdr_assert.svh"

module gdr_llr_pool
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = POOL_PAGES,
    parameter bit INLINE = 1'b0
) (
    input logic                            clk_i,
    // also the write ready, high in the first cycle after release, and sampled by the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdr_queue_cfg_t                  queue_cfg_i [NUM_QUEUES],
    input logic           [NUM_QUEUES-1:0] flush_free_i,

    // incoming beats
    input  logic                  wr_valid_i,
    output logic                  wr_ready_o,
    input  gdr_jid_t              wr_jid_i,
    input  logic     [ GEN_W-1:0] wr_gen_i,
    input  logic     [BEAT_W-1:0] wr_data_i,
    input  logic     [       5:0] wr_count_i,
    input  logic                  wr_last_i,
    input  logic                  wr_error_i,

    // look-aside prefetch
    input  logic         fetch_req_valid_i,
    output logic         fetch_req_ready_o,
    input  gdr_bus_req_t fetch_req_i,
    output logic         llr_fetch_req_valid_o,
    input  logic         llr_fetch_req_ready_i,
    output gdr_bus_req_t llr_fetch_req_o,

    // chain complete
    output logic               done_valid_o,
    output gdr_jid_t           done_jid_o,
    output logic     [E_W-1:0] done_count_o,
    output logic               done_error_o,

    // chain release from the scheduler
    input logic     free_valid_i,
    input gdr_jid_t free_jid_i,
    input logic [GEN_W-1:0] free_gen_i,

    // front-end read
    input  logic                  rd_req_valid_i,
    output logic                  rd_req_ready_o,
    input  gdr_jid_t              rd_req_jid_i,
    output logic                  rd_valid_o,
    input  logic                  rd_ready_i,
    output logic     [BEAT_W-1:0] rd_data_o,
    output logic                  rd_last_o,

    output logic drop_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;
  localparam int unsigned CHAIN_W = $bits(gdr_chain_t);
  localparam int unsigned DATA_DEPTH = PAGE_COUNT * POOL_PAGE_BEATS;
  localparam int unsigned DATA_ADDR_W = $clog2(DATA_DEPTH);
  localparam int unsigned LOOKUP_DEPTH = 4;
  localparam int unsigned LOOKUP_CNT_W = $clog2(LOOKUP_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SPLICE_W = $bits(gdr_splice_t);
  localparam logic [E_W-1:0] LLRS_MAX = '1;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_LOOKUP,
    RD_RUN
  } rd_state_e;

  gdr_chain_state_e                     st_q                [      JOBS];
  logic             [         JOBS-1:0] lookup_pend_q;
  logic             [  POOL_USED_W-1:0] used_q              [NUM_QUEUES];
  logic             [  POOL_USED_W-1:0] resv_q              [NUM_QUEUES];

  // beat pipeline
  logic                                 wr_take;
  logic                                 b1_valid_q;
  gdr_jid_t                             b1_jid_q;
  logic             [        GEN_W-1:0] b1_gen_q;
  logic             [       BEAT_W-1:0] b1_data_q;
  logic             [              5:0] b1_count_q;
  logic                                 b1_last_q;
  logic                                 b1_error_q;
  logic                                 fwd_valid_q;
  gdr_jid_t                             fwd_jid_q;
  gdr_chain_t                           fwd_chain_q;
  gdr_chain_t                           ct_rd_data;
  logic             [CHAIN_PAGES_W-1:0] rv_rd_data;
  gdr_chain_t                           cur;
  gdr_chain_state_e                     st_now;
  gdr_chain_state_e                     st_eff;
  logic             [      QUEUE_W-1:0] b1_queue;
  logic                                 gen_same;
  logic                                 start;
  logic                                 append;
  logic                                 zombie_hit;
  logic                                 zombie_gen_same;
  logic             [        GEN_W-1:0] zombie_gen_q      [JOBS];
  logic                                 discard_hit;
  logic                                 abandon;
  gdr_chain_t                           base;
  gdr_chain_t                           next;
  logic                                 active;
  logic                                 need_page;
  logic                                 limit_ok;
  logic                                 alloc;
  logic                                 overrun_now;
  logic                                 accept;
  logic                                 close;
  logic             [  POOL_PAGE_W-1:0] beat_page;
  logic                                 ct_we;
  gdr_chain_t                           ct_wr_data;
  logic                                 st_b1_we;
  gdr_chain_state_e                     st_b1_new;
  logic                                 done_fire;
  logic                                 resv_release;
  logic             [CHAIN_PAGES_W-1:0] resv_release_pages;
  logic                                 link_valid;
  logic                                 drop;
  logic             [            E_W:0] llrs_sum;

  // free list
  logic                                 pop_valid;
  logic             [  POOL_PAGE_W-1:0] pop_page;
  logic                                 splice_valid;
  gdr_splice_t                          splice;
  logic                                 next_req_valid;
  logic                                 next_req_ready;
  logic                                 next_rsp_valid;
  logic             [  POOL_PAGE_W-1:0] next_rsp_page;
  logic             [  POOL_USED_W-1:0] free_pages;

  // splice sources
  logic                                 beat_splice_valid_q;
  gdr_splice_t                          beat_splice_q;
  logic                                 read_splice_push;
  logic                                 read_splice_ready;
  gdr_splice_t                          read_splice_in;
  logic                                 read_splice_valid;
  gdr_splice_t                          read_splice_out;
  logic                                 read_splice_take;
  logic             [              1:0] read_splice_count;
  logic                                 cmd_splice_valid_q;
  gdr_splice_t                          cmd_splice_q;
  logic                                 cmd_splice_take;

  // commands
  logic                                 c0_valid;
  gdr_jid_t                             c0_jid;
  logic                                 c0_flush;
  gdr_chain_state_e                     c0_st;
  gdr_chain_state_e                     c0_new;
  logic                                 c0_splice;
  logic             [   NUM_QUEUES-1:0] flush_pend_q;
  logic             [       SLOT_W-1:0] flush_slot_q;
  logic             [      QUEUE_W-1:0] flush_queue;
  logic                                 flush_any;
  logic                                 flush_issue;
  logic                                 lookup_push_ready;
  logic                                 lookup_valid;
  gdr_jid_t                             lookup_jid;
  logic             [ LOOKUP_CNT_W-1:0] lookup_count;
  logic                                 lookup_take;
  logic                                 lookup_busy_q;
  logic             [      QUEUE_W-1:0] lookup_queue_q;

  // chain copy read port
  logic                                 cl_rd_en;
  gdr_jid_t                             cl_rd_addr;
  gdr_chain_t                           cl_rd_data;

  // read path
  rd_state_e                            rd_state_q;
  gdr_jid_t                             rd_jid_q;
  logic             [  POOL_PAGE_W-1:0] rd_page_q;
  logic             [PAGE_OFFSET_W-1:0] rd_off_q;
  logic             [   JOB_BEAT_W-1:0] rd_left_q;
  logic             [  POOL_PAGE_W-1:0] rd_next_q;
  logic                                 rd_next_valid_q;
  logic                                 rd_next_pend_q;
  logic                                 rd_start;
  logic                                 rd_issue;
  logic                                 rd_page_end;
  logic                                 rd_more_pages;
  logic                                 rd_credit;
  logic                                 rd_finish;
  logic                                 ret_valid_q;
  logic                                 ret_last_q;
  logic             [       BEAT_W-1:0] data_rd_data;
  logic             [    OUT_CNT_W-1:0] out_count;
  logic                                 out_push_ready;

  // look-aside forward
  logic                                 fwd_take;
  logic             [CHAIN_PAGES_W-1:0] fetch_pages;
  logic             [      QUEUE_W-1:0] fetch_queue;
  logic                                 lf_valid_q;
  gdr_bus_req_t                         lf_q;

  // the stream is never stalled, so writes are taken whenever the pool is out of reset
  assign wr_ready_o = rst_ni;
  assign wr_take = wr_valid_i && rst_ni;

  // chain records, one copy for the beat pipeline and one for releases and reads
  gdr_ram_1r1w #(
      .WIDTH(CHAIN_W),
      .DEPTH(JOBS)
  ) u_chain_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (wr_take),
      .rd_addr_i(wr_jid_i),
      .rd_data_o(ct_rd_data),
      .wr_en_i  (ct_we),
      .wr_addr_i(b1_jid_q),
      .wr_data_i(ct_wr_data)
  );

  gdr_ram_1r1w #(
      .WIDTH(CHAIN_W),
      .DEPTH(JOBS)
  ) u_chain_copy_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (cl_rd_en),
      .rd_addr_i(cl_rd_addr),
      .rd_data_o(cl_rd_data),
      .wr_en_i  (ct_we),
      .wr_addr_i(b1_jid_q),
      .wr_data_i(ct_wr_data)
  );

  // reserved pages of look-aside jobs
  if (!INLINE) begin : g_resv_ram
    gdr_ram_1r1w #(
        .WIDTH(CHAIN_PAGES_W),
        .DEPTH(JOBS)
    ) u_resv_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (wr_take),
        .rd_addr_i(wr_jid_i),
        .rd_data_o(rv_rd_data),
        .wr_en_i  (fwd_take),
        .wr_addr_i(fetch_req_i.tag),
        .wr_data_i(fetch_pages)
    );
  end else begin : g_no_resv_ram
    assign rv_rd_data = '0;
  end

  // beat data
  gdr_ram_1r1w #(
      .WIDTH(BEAT_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_issue),
      .rd_addr_i(DATA_ADDR_W'({rd_page_q, rd_off_q})),
      .rd_data_o(data_rd_data),
      .wr_en_i  (accept),
      .wr_addr_i(DATA_ADDR_W'({beat_page, base.beats[PAGE_OFFSET_W-1:0]})),
      .wr_data_i(b1_data_q)
  );

  gdr_pool_alloc #(
      .PAGE_COUNT(PAGE_COUNT)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pop_valid_o     (pop_valid),
      .pop_page_o      (pop_page),
      .pop_i           (alloc),
      .splice_valid_i  (splice_valid),
      .splice_head_i   (splice.head),
      .splice_tail_i   (splice.tail),
      .splice_pages_i  (splice.pages),
      .link_valid_i    (link_valid),
      .link_page_i     (base.tail),
      .link_next_i     (pop_page),
      .next_req_valid_i(next_req_valid),
      .next_req_ready_o(next_req_ready),
      .next_req_page_i (rd_page_q),
      .next_rsp_valid_o(next_rsp_valid),
      .next_rsp_page_o (next_rsp_page),
      .free_pages_o    (free_pages)
  );

  // stage b1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b1_jid_q <= '0;
      b1_gen_q <= '0;
      b1_count_q <= '0;
      b1_last_q <= 1'b0;
      b1_error_q <= 1'b0;
      fwd_valid_q <= 1'b0;
      fwd_jid_q <= '0;
      fwd_chain_q <= '0;
    end else begin
      b1_valid_q <= wr_take;
      if (wr_take) begin
        b1_jid_q   <= wr_jid_i;
        b1_gen_q   <= wr_gen_i;
        b1_count_q <= wr_count_i;
        b1_last_q  <= wr_last_i;
        b1_error_q <= wr_error_i;
      end
      fwd_valid_q <= ct_we;
      if (ct_we) begin
        fwd_jid_q   <= b1_jid_q;
        fwd_chain_q <= ct_wr_data;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_take) begin
      b1_data_q <= wr_data_i;
    end
  end

  // chain state seen by the beat, after a command in the same cycle
  assign cur = (fwd_valid_q && (fwd_jid_q == b1_jid_q)) ? fwd_chain_q : ct_rd_data;
  assign st_now = st_q[b1_jid_q];
  assign st_eff = (c0_valid && (c0_jid == b1_jid_q)) ? c0_new : st_now;
  assign b1_queue = b1_jid_q.queue;
  assign gen_same = (b1_gen_q == cur.gen);
  assign zombie_gen_same = (b1_gen_q == ((c0_valid && !c0_flush && (c0_jid == b1_jid_q))
                                         ? free_gen_i : zombie_gen_q[b1_jid_q]));

  // generation of each job released before any of its beats arrived
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned j = 0; j < JOBS; j++) begin
        zombie_gen_q[j] <= '0;
      end
    end else if (free_valid_i) begin
      zombie_gen_q[free_jid_i] <= free_gen_i;
    end
  end

  always_comb begin
    start = 1'b0;
    append = 1'b0;
    zombie_hit = 1'b0;
    discard_hit = 1'b0;
    abandon = 1'b0;
    if (b1_valid_q) begin
      if (INLINE) begin
        unique case (st_eff)
          CH_FREE:   start = 1'b1;
          CH_STALE:  start = !gen_same;
          // a job released before its first beat: only its own generation is stale
          CH_ZOMBIE: begin
            zombie_hit = zombie_gen_same;
            start = !zombie_gen_same;
          end
          CH_OPEN: begin
            append  = gen_same;
            start   = !gen_same;
            abandon = !gen_same && (cur.pages != '0);
          end
          default:   ;
        endcase
      end else begin
        unique case (st_eff)
          CH_RESV: start = 1'b1;
          CH_OPEN: append = 1'b1;
          CH_ZOMBIE: zombie_hit = 1'b1;
          CH_DISCARD: discard_hit = 1'b1;
          default: ;
        endcase
      end

      // a chain waiting for its release keeps its record until the release has read it
      if (start && (lookup_pend_q[b1_jid_q] || (c0_valid && (c0_jid == b1_jid_q) && c0_splice))) begin
        start   = 1'b0;
        abandon = 1'b0;
      end
    end
  end

  always_comb begin
    base = cur;
    if (start) begin
      base = '0;
      base.gen = b1_gen_q;
    end
  end

  assign active = start || append;
  assign need_page = active && !base.overrun && (base.beats[PAGE_OFFSET_W-1:0] == '0);
  assign limit_ok = INLINE ? (used_q[b1_queue] < POOL_USED_W'(queue_cfg_i[b1_queue].pool_share))
                           : (base.pages < rv_rd_data);
  assign alloc = need_page && pop_valid && limit_ok && (base.pages < CHAIN_PAGES_W'(CHAIN_MAX_PAGES));
  assign overrun_now = need_page && !alloc;
  assign accept = active && !base.overrun && !overrun_now;
  assign beat_page = alloc ? pop_page : base.tail;
  assign link_valid = alloc && (base.pages != '0);
  assign close = active && b1_last_q;
  assign llrs_sum = {1'b0, base.llrs} + (E_W + 1)'(b1_count_q);

  always_comb begin
    next = base;
    if (alloc) begin
      next.tail  = pop_page;
      next.pages = base.pages + 1'b1;
      if (base.pages == '0) begin
        next.head = pop_page;
      end
    end
    if (accept) begin
      next.beats = base.beats + 1'b1;
      next.llrs  = llrs_sum[E_W] ? LLRS_MAX : llrs_sum[E_W-1:0];
      next.error = base.error || b1_error_q;
    end
    if (overrun_now) begin
      next.overrun = 1'b1;
    end
  end

  // record, state and release decisions of the beat
  always_comb begin
    ct_we = 1'b0;
    ct_wr_data = next;
    st_b1_we = 1'b0;
    st_b1_new = CH_OPEN;
    done_fire = 1'b0;
    resv_release = 1'b0;
    resv_release_pages = '0;
    if (active) begin
      ct_we = 1'b1;
      st_b1_we = 1'b1;
      if (close) begin
        st_b1_new = CH_DONE;
        done_fire = 1'b1;
        resv_release = !INLINE;
        resv_release_pages = rv_rd_data - next.pages;
      end
    end else if (zombie_hit) begin
      // the first beat after a release of a job with no beats names the stale generation
      ct_we = 1'b1;
      ct_wr_data = '0;
      ct_wr_data.gen = b1_gen_q;
      st_b1_we = 1'b1;
      if (INLINE) begin
        st_b1_new = CH_STALE;
      end else if (b1_last_q) begin
        st_b1_new = CH_FREE;
        resv_release = 1'b1;
        resv_release_pages = rv_rd_data;
      end else begin
        st_b1_new = CH_DISCARD;
      end
    end else if (discard_hit && b1_last_q) begin
      st_b1_we = 1'b1;
      st_b1_new = CH_FREE;
      resv_release = 1'b1;
      resv_release_pages = rv_rd_data - cur.pages;
    end
  end

  assign drop = b1_valid_q && !accept;

  // beat results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_jid_o <= '0;
      done_count_o <= '0;
      done_error_o <= 1'b0;
      drop_o <= 1'b0;
      beat_splice_valid_q <= 1'b0;
      beat_splice_q <= '0;
    end else begin
      done_valid_o <= done_fire;
      if (done_fire) begin
        done_jid_o   <= b1_jid_q;
        done_count_o <= next.llrs;
        done_error_o <= next.error || next.overrun;
      end
      drop_o <= drop;
      beat_splice_valid_q <= abandon;
      if (abandon) begin
        beat_splice_q.head <= cur.head;
        beat_splice_q.tail <= cur.tail;
        beat_splice_q.pages <= cur.pages;
        beat_splice_q.queue_id <= b1_queue;
      end
    end
  end

  // A release from the scheduler takes effect in the cycle it arrives, ahead of the flush walk.
  assign flush_any = |flush_pend_q;
  always_comb begin
    flush_queue = '0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (flush_pend_q[q]) begin
        flush_queue = QUEUE_W'(q);
      end
    end
  end

  assign flush_issue = flush_any && !free_valid_i && (32'(lookup_count) + 2 <= LOOKUP_DEPTH);
  assign c0_valid = free_valid_i || flush_issue;
  assign c0_flush = !free_valid_i;
  assign c0_jid = free_valid_i ? free_jid_i : gdr_jid_t'({flush_queue, flush_slot_q});
  assign c0_st = st_q[c0_jid];

  always_comb begin
    c0_new = c0_st;
    c0_splice = 1'b0;
    unique case (c0_st)
      CH_FREE:   c0_new = (INLINE && !c0_flush) ? CH_ZOMBIE : CH_FREE;
      CH_RESV:   c0_new = CH_ZOMBIE;
      CH_OPEN: begin
        c0_new = INLINE ? CH_STALE : CH_DISCARD;
        c0_splice = 1'b1;
      end
      CH_DONE: begin
        c0_new = INLINE ? CH_STALE : CH_FREE;
        c0_splice = 1'b1;
      end
      CH_ZOMBIE: c0_new = (INLINE && c0_flush) ? CH_FREE : CH_ZOMBIE;
      default:   ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q <= '0;
      flush_slot_q <= '0;
    end else begin
      if (flush_issue) begin
        flush_slot_q <= flush_slot_q + 1'b1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (flush_free_i[q]) begin
          flush_pend_q[q] <= 1'b1;
        end else if (flush_issue && (flush_queue == QUEUE_W'(q)) && (&flush_slot_q)) begin
          flush_pend_q[q] <= 1'b0;
        end
      end
    end
  end

  gdr_fifo #(
      .WIDTH(JID_W),
      .DEPTH(LOOKUP_DEPTH)
  ) u_lookup_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(c0_valid && c0_splice),
      .push_ready_o(lookup_push_ready),
      .push_data_i (c0_jid),
      .pop_valid_o (lookup_valid),
      .pop_ready_i (lookup_take),
      .pop_data_o  (lookup_jid),
      .count_o     (lookup_count)
  );

  // release lookup, ahead of the read path on the copy port
  assign lookup_take = lookup_valid && !lookup_busy_q && !cmd_splice_valid_q;
  assign rd_start = rd_req_valid_i && rd_req_ready_o;
  assign rd_req_ready_o = (rd_state_q == RD_IDLE) && !lookup_take;
  assign cl_rd_en = lookup_take || rd_start;
  assign cl_rd_addr = lookup_take ? lookup_jid : rd_req_jid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_busy_q <= 1'b0;
      lookup_queue_q <= '0;
      cmd_splice_valid_q <= 1'b0;
      cmd_splice_q <= '0;
    end else begin
      lookup_busy_q <= lookup_take;
      if (lookup_take) begin
        lookup_queue_q <= lookup_jid.queue;
      end
      if (lookup_busy_q && (cl_rd_data.pages != '0)) begin
        cmd_splice_valid_q <= 1'b1;
        cmd_splice_q.head <= cl_rd_data.head;
        cmd_splice_q.tail <= cl_rd_data.tail;
        cmd_splice_q.pages <= cl_rd_data.pages;
        cmd_splice_q.queue_id <= lookup_queue_q;
      end else if (cmd_splice_take) begin
        cmd_splice_valid_q <= 1'b0;
      end
    end
  end

  // splice priority: beat, read path, release
  assign read_splice_take = read_splice_valid && !beat_splice_valid_q;
  assign cmd_splice_take = cmd_splice_valid_q && !beat_splice_valid_q && !read_splice_valid;
  assign splice_valid = beat_splice_valid_q || read_splice_valid || cmd_splice_valid_q;

  always_comb begin
    if (beat_splice_valid_q) begin
      splice = beat_splice_q;
    end else if (read_splice_valid) begin
      splice = read_splice_out;
    end else begin
      splice = cmd_splice_q;
    end
  end

  gdr_fifo #(
      .WIDTH(SPLICE_W),
      .DEPTH(2)
  ) u_read_splice_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(read_splice_push),
      .push_ready_o(read_splice_ready),
      .push_data_i (read_splice_in),
      .pop_valid_o (read_splice_valid),
      .pop_ready_i (read_splice_take),
      .pop_data_o  (read_splice_out),
      .count_o     (read_splice_count)
  );

  // read path
  assign rd_more_pages = 32'(rd_left_q) > (POOL_PAGE_BEATS - 32'(rd_off_q));
  assign rd_page_end = (&rd_off_q) || (rd_left_q == JOB_BEAT_W'(1));
  assign rd_credit = (32'(out_count) + 32'(ret_valid_q)) < OUT_DEPTH;
  assign rd_issue = (rd_state_q == RD_RUN) && (rd_left_q != '0) && rd_credit
                    && (!rd_page_end || ((!rd_more_pages || rd_next_valid_q) && read_splice_ready));
  assign rd_finish = rd_issue && (rd_left_q == JOB_BEAT_W'(1));
  assign next_req_valid = (rd_state_q == RD_RUN) && rd_more_pages && !rd_next_valid_q && !rd_next_pend_q;

  assign read_splice_push = rd_issue && rd_page_end;
  assign read_splice_in.head = rd_page_q;
  assign read_splice_in.tail = rd_page_q;
  assign read_splice_in.pages = CHAIN_PAGES_W'(1);
  assign read_splice_in.queue_id = rd_jid_q.queue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_IDLE;
      rd_jid_q <= '0;
      rd_page_q <= '0;
      rd_off_q <= '0;
      rd_left_q <= '0;
      rd_next_q <= '0;
      rd_next_valid_q <= 1'b0;
      rd_next_pend_q <= 1'b0;
      ret_valid_q <= 1'b0;
      ret_last_q <= 1'b0;
    end else begin
      ret_valid_q <= rd_issue;
      ret_last_q  <= rd_finish;
      unique case (rd_state_q)
        RD_IDLE: begin
          if (rd_start) begin
            rd_state_q <= RD_LOOKUP;
            rd_jid_q   <= rd_req_jid_i;
          end
        end
        RD_LOOKUP: begin
          rd_state_q <= RD_RUN;
          rd_page_q <= cl_rd_data.head;
          rd_off_q <= '0;
          rd_left_q <= cl_rd_data.beats;
          rd_next_valid_q <= 1'b0;
          rd_next_pend_q <= 1'b0;
        end
        RD_RUN: begin
          if (next_req_valid && next_req_ready) begin
            rd_next_pend_q <= 1'b1;
          end
          if (next_rsp_valid) begin
            rd_next_q <= next_rsp_page;
            rd_next_valid_q <= 1'b1;
            rd_next_pend_q <= 1'b0;
          end
          if (rd_issue) begin
            rd_left_q <= rd_left_q - 1'b1;
            if (rd_page_end) begin
              rd_page_q <= rd_next_q;
              rd_off_q <= '0;
              rd_next_valid_q <= 1'b0;
            end else begin
              rd_off_q <= rd_off_q + 1'b1;
            end
          end
          if (rd_finish || (rd_left_q == '0)) begin
            rd_state_q <= RD_IDLE;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  gdr_fifo #(
      .WIDTH(BEAT_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ret_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i ({ret_last_q, data_rd_data}),
      .pop_valid_o (rd_valid_o),
      .pop_ready_i (rd_ready_i),
      .pop_data_o  ({rd_last_o, rd_data_o}),
      .count_o     (out_count)
  );

  // look-aside forward against the share
  assign fetch_queue = fetch_req_i.tag[JID_W-1-:QUEUE_W];
  assign fetch_pages = CHAIN_PAGES_W'((32'(fetch_req_i.beats) + POOL_PAGE_BEATS - 1) >> PAGE_OFFSET_W);

  if (!INLINE) begin : g_forward
    logic share_ok;

    assign share_ok = (32'(used_q[fetch_queue]) + 32'(resv_q[fetch_queue]) + 32'(fetch_pages))
                      <= 32'(queue_cfg_i[fetch_queue].pool_share);
    assign fetch_req_ready_o = (st_q[fetch_req_i.tag] == CH_FREE) && share_ok
                               && (!lf_valid_q || llr_fetch_req_ready_i);
  end else begin : g_no_forward
    assign fetch_req_ready_o = 1'b0;
  end

  assign fwd_take = fetch_req_valid_i && fetch_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lf_valid_q <= 1'b0;
      lf_q <= '0;
    end else begin
      if (fwd_take) begin
        lf_valid_q <= 1'b1;
        lf_q <= fetch_req_i;
      end else if (llr_fetch_req_ready_i) begin
        lf_valid_q <= 1'b0;
      end
    end
  end

  assign llr_fetch_req_valid_o = lf_valid_q;
  assign llr_fetch_req_o = lf_q;

  // The beat writes the chain state last because its decision already saw every other update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < JOBS; j++) begin
        st_q[j] <= CH_FREE;
      end
      lookup_pend_q <= '0;
    end else begin
      if (c0_valid) begin
        st_q[c0_jid] <= c0_new;
      end
      if (fwd_take) begin
        st_q[fetch_req_i.tag] <= CH_RESV;
      end
      if (rd_start) begin
        st_q[rd_req_jid_i] <= CH_READ;
      end
      if (rd_finish) begin
        st_q[rd_jid_q] <= INLINE ? CH_STALE : CH_FREE;
      end
      if (st_b1_we) begin
        st_q[b1_jid_q] <= st_b1_new;
      end

      if (c0_valid && c0_splice) begin
        lookup_pend_q[c0_jid] <= 1'b1;
      end
      if (lookup_take) begin
        lookup_pend_q[lookup_jid] <= 1'b0;
      end
    end
  end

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
        logic [POOL_USED_W-1:0] resv_add;
        logic [POOL_USED_W-1:0] resv_sub;
        used_add = (alloc && (b1_queue == QUEUE_W'(q))) ? POOL_USED_W'(1) : '0;
        used_sub = (splice_valid && (splice.queue_id == QUEUE_W'(q))) ? POOL_USED_W'(splice.pages) : '0;
        resv_add = (fwd_take && (fetch_queue == QUEUE_W'(q))) ? POOL_USED_W'(fetch_pages) : '0;
        resv_sub = '0;
        if (!INLINE && (b1_queue == QUEUE_W'(q))) begin
          resv_sub = (alloc ? POOL_USED_W'(1) : '0)
                     + (resv_release ? POOL_USED_W'(resv_release_pages) : '0);
        end
        used_q[q] <= used_q[q] + used_add - used_sub;
        resv_q[q] <= resv_q[q] + resv_add - resv_sub;
      end
    end
  end

  // fields of the record copy that only the beat pipeline needs
  logic unused_copy;
  assign unused_copy = ^{cl_rd_data.gen, cl_rd_data.llrs, cl_rd_data.overrun, cl_rd_data.error,
                         read_splice_count};

`ifndef SYNTHESIS
  logic [31:0] pages_in_use;

  always_comb begin
    pages_in_use = 32'(free_pages);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pages_in_use = pages_in_use + 32'(used_q[q]);
    end
  end

  `GDR_ASSERT(pages_conserved, pages_in_use == PAGE_COUNT)
`endif

  `GDR_ASSERT(
      alloc_within_share,
      (alloc && INLINE) |-> (used_q[b1_queue] < POOL_USED_W'(queue_cfg_i[b1_queue].pool_share)))
  `GDR_ASSERT(read_only_finished_chain, rd_start |-> (st_q[rd_req_jid_i] == CH_DONE))
  `GDR_ASSERT(free_not_while_read, free_valid_i |-> (st_q[free_jid_i] != CH_READ))
  `GDR_ASSERT(lookup_never_overflows, (c0_valid && c0_splice) |-> lookup_push_ready)
  `GDR_ASSERT(out_never_overflows, ret_valid_q |-> out_push_ready)
  `GDR_ASSERT(read_not_empty, (rd_state_q == RD_LOOKUP) |-> (cl_rd_data.beats != '0))
  `GDR_ASSERT(fetch_to_free_chain, fwd_take |-> (st_q[fetch_req_i.tag] == CH_FREE))
  `GDR_ASSERT(reserve_never_negative, resv_release |-> (rv_rd_data >= next.pages))
  `GDR_ASSERT_HOLD(rd_hold, rd_valid_o, rd_ready_i, {rd_last_o, rd_data_o})
  `GDR_ASSERT_HOLD(fetch_hold, llr_fetch_req_valid_o, llr_fetch_req_ready_i, llr_fetch_req_o)
  `GDR_ASSERT_KNOWN(done_known, done_valid_o)
  `GDR_ASSERT_KNOWN(drop_known, drop_o)
  `GDR_ASSERT_KNOWN(rd_valid_known, rd_valid_o)

endmodule
