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
    input logic                 free_valid_i,
    input gdr_jid_t             free_jid_i,
    input logic     [GEN_W-1:0] free_gen_i,

    // front-end read
    input  logic                  rd_req_valid_i,
    output logic                  rd_req_ready_o,
    input  gdr_jid_t              rd_req_jid_i,
    output logic                  rd_valid_o,
    input  logic                  rd_ready_i,
    output logic     [BEAT_W-1:0] rd_data_o,
    output logic                  rd_last_o,

    output logic               drop_o,
    output logic [QUEUE_W-1:0] drop_queue_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;
  localparam int unsigned CHAIN_W = $bits(gdr_chain_t);
  localparam logic [E_W-1:0] LLRS_MAX = '1;

  // chain state per job
  gdr_chain_state_e                     st_q                [      JOBS];
  logic             [         JOBS-1:0] lookup_pend_q;
  logic             [        GEN_W-1:0] zombie_gen_q        [      JOBS];

  // beat pipeline
  logic                                 wr_take;
  logic                                 b1_valid_q;
  gdr_jid_t                             b1_jid_q;
  logic             [        GEN_W-1:0] b1_gen_q;
  logic             [              5:0] b1_count_q;
  logic                                 b1_last_q;
  logic                                 b1_error_q;
  gdr_chain_state_e                     st_pre_q;
  gdr_chain_state_e                     st_pre_next;
  logic                                 pend_pre_q;
  logic                                 pend_pre_next;
  logic             [        GEN_W-1:0] zombie_pre_q;
  logic             [        GEN_W-1:0] zombie_pre_next;
  logic                                 fwd_valid_q;
  gdr_jid_t                             fwd_jid_q;
  gdr_chain_t                           fwd_chain_q;
  gdr_chain_t                           ct_rd_data;
  logic             [CHAIN_PAGES_W-1:0] rv_rd_data;
  logic                                 rv_fwd_valid_q;
  logic             [CHAIN_PAGES_W-1:0] rv_fwd_q;
  logic             [CHAIN_PAGES_W-1:0] resv_pages;
  logic             [CHAIN_PAGES_W-1:0] fetch_pages;
  gdr_chain_t                           cur;
  logic                                 c0_hit;
  logic                                 pend_eff;
  logic                                 cancel;
  logic             [      QUEUE_W-1:0] b1_queue;
  logic                                 gen_same;
  logic                                 start;
  logic                                 append;
  logic                                 zombie_hit;
  logic                                 zombie_gen_same;
  logic                                 discard_hit;
  logic                                 abandon;
  gdr_chain_t                           base;
  gdr_chain_t                           next;
  logic                                 active;
  logic                                 need_page;
  logic             [         FILL_W:0] fill_sum;
  logic             [         FILL_W:0] fill_sum_cur;
  logic                                 full;
  logic                                 spill;
  logic                                 opens;
  logic                                 opens_cur;
  logic                                 store_valid;
  logic                                 spill_valid;
  logic             [  POOL_PAGE_W-1:0] store_page;
  logic             [PAGE_OFFSET_W-1:0] store_offset;
  logic             [       BEAT_W-1:0] pack_low;
  logic             [       BEAT_W-1:0] pack_high;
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
  logic                                 alloc_fresh;
  logic                                 alloc_more;
  logic             [CHAIN_PAGES_W-1:0] resv_left;
  logic                                 resv_release;
  logic             [CHAIN_PAGES_W-1:0] resv_used;
  logic             [CHAIN_PAGES_W-1:0] drawn_pages;
  logic                                 link_valid;
  logic                                 drop;
  logic             [            E_W:0] llrs_sum;

  // free list and shares
  logic                                 pop_valid;
  logic             [  POOL_PAGE_W-1:0] pop_page;
  logic                                 splice_valid;
  gdr_splice_t                          splice;
  logic                                 next_req_valid;
  logic                                 next_req_ready;
  logic             [  POOL_PAGE_W-1:0] next_req_page;
  logic                                 next_rsp_valid;
  logic             [  POOL_PAGE_W-1:0] next_rsp_page;
  logic             [  POOL_USED_W-1:0] free_pages;
  logic             [   NUM_QUEUES-1:0] share_room;
  logic             [  POOL_USED_W-1:0] share_used          [NUM_QUEUES];
  logic                                 fetch_take;

  // splice sources
  logic                                 beat_splice_valid_q;
  gdr_splice_t                          beat_splice_q;
  logic                                 read_splice_valid;
  gdr_splice_t                          read_splice;
  logic                                 read_splice_take;
  logic                                 cmd_splice_valid;
  gdr_splice_t                          cmd_splice;
  logic                                 cmd_splice_take;

  // releases and the flush walk
  logic                                 c0_valid;
  gdr_jid_t                             c0_jid;
  logic                                 c0_flush;
  gdr_chain_state_e                     c0_st;
  logic                                 lookup_take;
  gdr_jid_t                             lookup_jid;
  logic                                 lookup_live_q;

  // chain copy read port and read path
  logic                                 cl_rd_en;
  gdr_jid_t                             cl_rd_addr;
  gdr_chain_t                           cl_rd_data;
  logic                                 rd_start;
  logic                                 rd_finish;
  gdr_jid_t                             rd_jid;

  // state after a release or flush of a job in the given state
  function automatic gdr_chain_state_e release_state(input gdr_chain_state_e state,
                                                     input logic flush);
    gdr_chain_state_e result;
    unique case (state)
      CH_FREE:   result = (INLINE && !flush) ? CH_ZOMBIE : CH_FREE;
      CH_RESV:   result = CH_ZOMBIE;
      CH_OPEN:   result = INLINE ? CH_STALE : CH_DISCARD;
      CH_DONE:   result = INLINE ? CH_STALE : CH_FREE;
      CH_ZOMBIE: result = (INLINE && flush) ? CH_FREE : CH_ZOMBIE;
      // the slot's last chain was read or dropped, so this job had no beats yet
      CH_STALE:  result = (INLINE && !flush) ? CH_ZOMBIE : CH_STALE;
      default:   result = state;
    endcase
    return result;
  endfunction

  function automatic logic release_splice(input gdr_chain_state_e state);
    return (state == CH_OPEN) || (state == CH_DONE);
  endfunction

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

  // page allocator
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
      .next_req_page_i (next_req_page),
      .next_rsp_valid_o(next_rsp_valid),
      .next_rsp_page_o (next_rsp_page),
      .free_pages_o    (free_pages)
  );

  // packing of beats into whole beats of the chain
  gdr_pool_pack u_pack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_take_i (wr_take),
      .beat_jid_i  (wr_jid_i),
      .beat_data_i (wr_data_i),
      .pack_jid_i  (b1_jid_q),
      .pack_fill_i (base.fill),
      .pack_count_i(b1_count_q),
      .pack_keep_i (accept),
      .low_o       (pack_low),
      .high_o      (pack_high)
  );

  // data store and read path
  gdr_pool_store #(
      .PAGE_COUNT(PAGE_COUNT)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .store_valid_i   (store_valid),
      .store_page_i    (store_page),
      .store_offset_i  (store_offset),
      .store_data_i    (pack_low),
      .spill_valid_i   (spill_valid),
      .spill_page_i    (beat_page),
      .spill_data_i    (pack_high),
      .rd_req_valid_i  (rd_req_valid_i),
      .rd_req_ready_o  (rd_req_ready_o),
      .rd_req_jid_i    (rd_req_jid_i),
      .rd_hold_i       (lookup_take),
      .chain_head_i    (cl_rd_data.head),
      .chain_beats_i   (cl_rd_data.beats),
      .rd_finish_o     (rd_finish),
      .rd_jid_o        (rd_jid),
      .next_req_valid_o(next_req_valid),
      .next_req_ready_i(next_req_ready),
      .next_req_page_o (next_req_page),
      .next_rsp_valid_i(next_rsp_valid),
      .next_rsp_page_i (next_rsp_page),
      .splice_valid_o  (read_splice_valid),
      .splice_take_i   (read_splice_take),
      .splice_o        (read_splice),
      .rd_valid_o      (rd_valid_o),
      .rd_ready_i      (rd_ready_i),
      .rd_data_o       (rd_data_o),
      .rd_last_o       (rd_last_o)
  );

  assign rd_start = rd_req_valid_i && rd_req_ready_o;

  // share accounting and look-aside forward
  gdr_pool_share #(
      .INLINE(INLINE)
  ) u_share (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .queue_cfg_i          (queue_cfg_i),
      .beat_queue_i         (b1_queue),
      .alloc_i              (alloc),
      .resv_used_i          (resv_used),
      .splice_valid_i       (splice_valid),
      .splice_queue_i       (splice.queue_id),
      .splice_pages_i       (splice.pages),
      .resv_rd_en_i         (wr_take),
      .resv_rd_jid_i        (wr_jid_i),
      .resv_rd_pages_o      (rv_rd_data),
      .room_o               (share_room),
      .used_o               (share_used),
      .fetch_req_valid_i    (fetch_req_valid_i),
      .fetch_req_ready_o    (fetch_req_ready_o),
      .fetch_req_i          (fetch_req_i),
      .fetch_chain_free_i   (st_q[fetch_req_i.tag] == CH_FREE),
      .fetch_take_o         (fetch_take),
      .llr_fetch_req_valid_o(llr_fetch_req_valid_o),
      .llr_fetch_req_ready_i(llr_fetch_req_ready_i),
      .llr_fetch_req_o      (llr_fetch_req_o)
  );

  // The beat reads its chain state in the cycle it is taken, with every update of that edge
  // applied, so the decision in the next cycle starts from registers.
  always_comb begin
    gdr_chain_state_e st_read;
    st_read = st_q[wr_jid_i];
    st_pre_next = st_read;
    if (rd_finish && (rd_jid == wr_jid_i)) begin
      st_pre_next = INLINE ? CH_STALE : CH_FREE;
    end
    if (c0_valid && (c0_jid == wr_jid_i)) begin
      st_pre_next = release_state(c0_st, c0_flush);
    end
    if (fetch_take && (gdr_jid_t'(fetch_req_i.tag) == wr_jid_i)) begin
      st_pre_next = CH_RESV;
    end
    if (rd_start && (rd_req_jid_i == wr_jid_i)) begin
      st_pre_next = CH_READ;
    end
    if (st_b1_we && !c0_hit && (b1_jid_q == wr_jid_i)) begin
      st_pre_next = st_b1_new;
    end

    pend_pre_next = lookup_pend_q[wr_jid_i];
    if (cancel && (b1_jid_q == wr_jid_i)) begin
      pend_pre_next = 1'b0;
    end
    if (lookup_take && (lookup_jid == wr_jid_i)) begin
      pend_pre_next = 1'b0;
    end
    if (c0_valid && (c0_jid == wr_jid_i) && release_splice(c0_st)) begin
      pend_pre_next = 1'b1;
    end

    zombie_pre_next = zombie_gen_q[wr_jid_i];
    if (free_valid_i && (free_jid_i == wr_jid_i)) begin
      zombie_pre_next = free_gen_i;
    end
  end

  // stage b1 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b1_jid_q <= '0;
      b1_gen_q <= '0;
      b1_count_q <= '0;
      b1_last_q <= 1'b0;
      b1_error_q <= 1'b0;
      st_pre_q <= CH_FREE;
      pend_pre_q <= 1'b0;
      zombie_pre_q <= '0;
      rv_fwd_valid_q <= 1'b0;
      rv_fwd_q <= '0;
      fwd_valid_q <= 1'b0;
      fwd_jid_q <= '0;
      fwd_chain_q <= '0;
    end else begin
      b1_valid_q <= wr_take;
      if (wr_take) begin
        b1_jid_q <= wr_jid_i;
        b1_gen_q <= wr_gen_i;
        b1_count_q <= wr_count_i;
        b1_last_q <= wr_last_i;
        b1_error_q <= wr_error_i;
        st_pre_q <= st_pre_next;
        pend_pre_q <= pend_pre_next;
        zombie_pre_q <= zombie_pre_next;
        rv_fwd_valid_q <= fetch_take && (gdr_jid_t'(fetch_req_i.tag) == wr_jid_i);
        rv_fwd_q <= fetch_pages;
      end
      fwd_valid_q <= ct_we;
      if (ct_we) begin
        fwd_jid_q   <= b1_jid_q;
        fwd_chain_q <= ct_wr_data;
      end
    end
  end

  assign cur = (fwd_valid_q && (fwd_jid_q == b1_jid_q)) ? fwd_chain_q : ct_rd_data;
  assign b1_queue = b1_jid_q.queue;
  assign gen_same = (b1_gen_q == cur.gen);
  assign zombie_gen_same = (b1_gen_q == zombie_pre_q);

  // The reservation RAM is written at the end of the cycle a request is taken, so a beat
  // taken in that cycle gets the request's pages from a register instead.
  assign fetch_pages = CHAIN_PAGES_W'((32'(fetch_req_i.beats) + POOL_PAGE_BEATS - 1)
                                     >> PAGE_OFFSET_W);
  assign resv_pages = rv_fwd_valid_q ? rv_fwd_q : rv_rd_data;

  // a release in the decision cycle comes after the beat, which was taken a cycle earlier
  assign c0_hit = c0_valid && b1_valid_q && (c0_jid == b1_jid_q);

  // a lookup taken in this cycle still reads the released record before the beat writes it
  assign pend_eff = pend_pre_q && !(lookup_take && (lookup_jid == b1_jid_q));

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
        unique case (st_pre_q)
          CH_FREE:  start = 1'b1;
          CH_STALE: start = !gen_same;
          // a job released before its first beat: only its own generation is stale
          CH_ZOMBIE: begin
            zombie_hit = zombie_gen_same;
            start = !zombie_gen_same;
          end
          CH_OPEN: begin
            append = gen_same;
            start  = !gen_same;
          end
          default:  ;
        endcase
      end else begin
        unique case (st_pre_q)
          CH_RESV: start = 1'b1;
          CH_OPEN: append = 1'b1;
          CH_ZOMBIE: zombie_hit = 1'b1;
          CH_DISCARD: discard_hit = 1'b1;
          default: ;
        endcase
      end
    end

    // A beat that replaces the record hands back its pages, those of an open chain of another
    // generation or of a released chain still waiting for its lookup. The waiting lookup is
    // cancelled, because the record it would read is overwritten.
    cancel  = (start || zombie_hit) && pend_eff;
    abandon = ((start && (st_pre_q == CH_OPEN)) || cancel) && (cur.pages != '0);
  end

  always_comb begin
    base = cur;
    if (start) begin
      base = '0;
      base.gen = b1_gen_q;
    end
  end

  assign active = start || append;

  // A beat opens a chain beat when the chain's last beat is whole or when the beat overflows
  // it. Only an opened beat can need a page.
  assign fill_sum = (FILL_W + 1)'(base.fill) + (FILL_W + 1)'(b1_count_q);
  assign full = fill_sum[FILL_W];
  assign spill = full && (fill_sum[FILL_W-1:0] != '0);
  assign opens = (base.fill == '0) || spill;
  assign fill_sum_cur = (FILL_W + 1)'(cur.fill) + (FILL_W + 1)'(b1_count_q);
  assign opens_cur = (cur.fill == '0) || (fill_sum_cur > (FILL_W + 1)'(BEAT_LLRS));
  assign need_page = active && !base.overrun && opens && (base.beats[PAGE_OFFSET_W-1:0] == '0);

  // The page decision is formed for a new and for a continued chain, and the generation
  // compare only selects one.
  assign alloc_fresh = pop_valid && (INLINE ? share_room[b1_queue] : (resv_pages != '0));
  assign alloc_more = pop_valid && !cur.overrun && opens_cur && (cur.beats[PAGE_OFFSET_W-1:0] == '0)
                      && (INLINE ? share_room[b1_queue] : (cur.pages < resv_pages))
                      && (cur.pages < CHAIN_PAGES_W'(CHAIN_MAX_PAGES));
  assign alloc = start ? alloc_fresh : (append && alloc_more);
  assign resv_left = resv_pages - cur.pages;
  assign overrun_now = need_page && !alloc;
  assign accept = active && !base.overrun && !overrun_now;
  assign beat_page = alloc ? pop_page : base.tail;
  assign link_valid = alloc && (base.pages != '0);
  assign close = active && b1_last_q;

  // A chain beat is stored once it is whole or at the job's last beat, so every beat stores
  // at most one beat, apart from a last beat that overflows a partial one.
  assign store_valid = accept && (full || b1_last_q);
  assign spill_valid = accept && b1_last_q && spill;
  assign store_page = (base.fill == '0) ? beat_page : base.tail;
  assign store_offset = base.beats[PAGE_OFFSET_W-1:0] - PAGE_OFFSET_W'(base.fill != '0);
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
      next.beats = base.beats + JOB_BEAT_W'(opens);
      next.fill  = fill_sum[FILL_W-1:0];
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
    resv_used = '0;
    if (active) begin
      ct_we = 1'b1;
      st_b1_we = 1'b1;
      resv_used = CHAIN_PAGES_W'(alloc);
      if (close) begin
        st_b1_new = CH_DONE;
        // a chain released in this cycle reports no completion
        done_fire = !c0_hit;
        resv_release = !INLINE;
        // the page taken by the last beat leaves the reservation either way
        resv_used = start ? resv_pages : resv_left;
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
        resv_used = resv_pages;
      end else begin
        st_b1_new = CH_DISCARD;
      end
    end else if (discard_hit && b1_last_q) begin
      st_b1_we = 1'b1;
      st_b1_new = CH_FREE;
      resv_release = 1'b1;
      resv_used = resv_left;
    end
    if (INLINE) begin
      resv_used = '0;
    end
  end

  assign drop = b1_valid_q && !accept;

  // pages the job has drawn from its reservation; a record under a released job with no
  // beats still belongs to the slot's previous chain
  assign drawn_pages = zombie_hit ? '0 : next.pages;

  // beat results
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
      done_jid_o <= '0;
      done_count_o <= '0;
      done_error_o <= 1'b0;
      drop_o <= 1'b0;
      drop_queue_o <= '0;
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
      if (drop) begin
        drop_queue_o <= b1_queue;
      end
      beat_splice_valid_q <= abandon;
      if (abandon) begin
        beat_splice_q.head <= cur.head;
        beat_splice_q.tail <= cur.tail;
        beat_splice_q.pages <= cur.pages;
        beat_splice_q.queue_id <= b1_queue;
      end
    end
  end

  // releases from the scheduler and the flush walk
  gdr_pool_release u_release (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_free_i  (flush_free_i),
      .free_valid_i  (free_valid_i),
      .free_jid_i    (free_jid_i),
      .cmd_valid_o   (c0_valid),
      .cmd_flush_o   (c0_flush),
      .cmd_jid_o     (c0_jid),
      .cmd_splice_i  (release_splice(c0_st)),
      .lookup_take_o (lookup_take),
      .lookup_jid_o  (lookup_jid),
      .chain_head_i  (cl_rd_data.head),
      .chain_tail_i  (cl_rd_data.tail),
      .chain_pages_i (lookup_live_q ? cl_rd_data.pages : '0),
      .splice_valid_o(cmd_splice_valid),
      .splice_take_i (cmd_splice_take),
      .splice_o      (cmd_splice)
  );

  // A release of the beat's own job finds the state the beat leaves. A release in the cycle
  // the read of the slot's chain finishes finds that chain already released.
  always_comb begin
    c0_st = st_q[c0_jid];
    if (rd_finish && (rd_jid == c0_jid)) begin
      c0_st = INLINE ? CH_STALE : CH_FREE;
    end
    if (c0_hit && st_b1_we) begin
      c0_st = st_b1_new;
    end
  end

  // the release lookup goes ahead of the read path on the copy port
  assign cl_rd_en = lookup_take || rd_start;
  assign cl_rd_addr = lookup_take ? lookup_jid : rd_req_jid_i;

  // splice priority: beat, read path, release
  assign read_splice_take = read_splice_valid && !beat_splice_valid_q;
  assign cmd_splice_take = cmd_splice_valid && !beat_splice_valid_q && !read_splice_valid;
  assign splice_valid = beat_splice_valid_q || read_splice_valid || cmd_splice_valid;

  always_comb begin
    if (beat_splice_valid_q) begin
      splice = beat_splice_q;
    end else if (read_splice_valid) begin
      splice = read_splice;
    end else begin
      splice = cmd_splice;
    end
  end

  // The beat writes the chain state last because its decision already saw every other update.
  // A release of the same job in that cycle writes the state after the beat instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < JOBS; j++) begin
        st_q[j] <= CH_FREE;
      end
      lookup_pend_q <= '0;
    end else begin
      if (rd_finish) begin
        st_q[rd_jid] <= INLINE ? CH_STALE : CH_FREE;
      end
      if (c0_valid) begin
        st_q[c0_jid] <= release_state(c0_st, c0_flush);
      end
      if (fetch_take) begin
        st_q[fetch_req_i.tag] <= CH_RESV;
      end
      if (rd_start) begin
        st_q[rd_req_jid_i] <= CH_READ;
      end
      if (st_b1_we && !c0_hit) begin
        st_q[b1_jid_q] <= st_b1_new;
      end

      // a new release of a job outlasts the lookup or cancel of its previous one
      if (cancel) begin
        lookup_pend_q[b1_jid_q] <= 1'b0;
      end
      if (lookup_take) begin
        lookup_pend_q[lookup_jid] <= 1'b0;
      end
      if (c0_valid && release_splice(c0_st)) begin
        lookup_pend_q[c0_jid] <= 1'b1;
      end
    end
  end

  // A lookup finds no pages when a new chain took its record over or an earlier lookup of the
  // job already returned it, so each released record is returned once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_live_q <= 1'b0;
    end else begin
      lookup_live_q <= lookup_take && lookup_pend_q[lookup_jid];
    end
  end

  // fields of the record copy that only the beat pipeline needs
  logic unused_copy;
  assign unused_copy = ^{
    cl_rd_data.gen, cl_rd_data.fill, cl_rd_data.llrs, cl_rd_data.overrun, cl_rd_data.error
  };

`ifndef SYNTHESIS
  logic [31:0] pages_in_use;

  always_comb begin
    pages_in_use = 32'(free_pages);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      pages_in_use = pages_in_use + 32'(share_used[q]);
    end
  end

  `GDR_ASSERT(pages_conserved, pages_in_use == PAGE_COUNT)
  `GDR_ASSERT(state_read_current, b1_valid_q |-> (st_pre_q == st_q[b1_jid_q]))
  `GDR_ASSERT(pending_read_current, b1_valid_q |-> (pend_pre_q == lookup_pend_q[b1_jid_q]))
  `GDR_ASSERT(generation_read_current, b1_valid_q |-> (zombie_pre_q == zombie_gen_q[b1_jid_q]))
`endif

  `GDR_ASSERT(read_only_finished_chain, rd_start |-> (st_q[rd_req_jid_i] == CH_DONE))
  `GDR_ASSERT(
      free_not_while_read,
      free_valid_i |-> (st_q[free_jid_i] != CH_READ) || (rd_finish && (rd_jid == free_jid_i)))
  `GDR_ASSERT(reserve_never_negative, resv_release |-> (resv_pages >= drawn_pages))
  `GDR_ASSERT(finish_only_read_chain, rd_finish |-> (st_q[rd_jid] == CH_READ))
  `GDR_ASSERT_KNOWN(done_known, done_valid_o)
  `GDR_ASSERT_KNOWN(drop_known, drop_o)

endmodule
