`include "gdr_prove.svh"

module gdr_harq_alloc_prop
  import gdr_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = 8,
    localparam int unsigned COUNT_W = HARQ_PAGE_W + 1,
    localparam int unsigned INDEX_W = $clog2(PAGE_COUNT),
    localparam int unsigned CFG_W = 4,
    localparam int unsigned STIM_W = CFG_W * (NUM_QUEUES + 1) + CB_PAGE_W + 10 + HARQ_PAGE_W
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic [NUM_QUEUES-1:0][CFG_W-1:0] quota_raw;
  logic quota_hold_raw;
  logic [CFG_W-1:0] pages_raw;
  logic check_queue_raw;
  logic [CB_PAGE_W-1:0] check_pages_raw;
  logic check_hold_raw;
  logic pop_queue_raw;
  logic join_queue_raw;
  logic [QUEUE_W-1:0] check_queue;
  logic [CB_PAGE_W-1:0] check_pages;
  logic charge_raw;
  logic pop_raw;
  logic join_raw;
  logic [1:0] join_delay_raw;
  logic join_request;
  logic [QUEUE_W-1:0] pop_queue;
  logic [HARQ_PAGE_W-1:0] stale_data;

  // page count taken in reset and held, quotas free in every cycle
  logic [NUM_QUEUES-1:0][CFG_W-1:0] quota_now;
  logic [NUM_QUEUES-1:0][CFG_W-1:0] quota_q;
  logic [CFG_W-1:0] pages_q;
  logic [HARQ_PAGE_W:0] quota[NUM_QUEUES];
  logic [COUNT_W-1:0] usable;

  // pages held by chains and their queues, reservations not yet allocated
  logic [PAGE_COUNT-1:0] held_q;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] credit_q;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] used_q;
  logic pop_pending_q;
  logic [COUNT_W-1:0] taken_q;
  logic [QUEUE_W-1:0] pop_queue_q;
  logic [COUNT_W-1:0] credit_total;
  logic [COUNT_W-1:0] model_free;
  logic [COUNT_W:0] check_need;
  logic model_fits;
  logic [COUNT_W:0] model_need_q;
  logic model_pool_q;
  logic [QUEUE_W-1:0] check_queue_q;
  logic [CB_PAGE_W-1:0] check_pages_q;
  logic moved_q;
  logic check_current;

  // one chain each for queues 0 and 15, pages in link order
  logic [1:0][PAGE_COUNT-1:0][INDEX_W-1:0] chain_page_q;
  logic [1:0][COUNT_W-1:0] chain_count_q;
  logic [1:0][PAGE_COUNT-1:0] chain_held_q;

  // the free list as the allocator must hold it, front first, and the page counter
  logic [PAGE_COUNT-1:0][INDEX_W-1:0] list_q, list_d;
  logic [COUNT_W-1:0] list_len_q, list_len_d;
  logic [COUNT_W-1:0] fresh_q;
  logic [HARQ_PAGE_W-1:0] expect_page_q;
  logic list_disjoint;

  // next-page table; read data hold only for the cycle after the read, as other readers share it
  logic [PAGE_COUNT-1:0][HARQ_PAGE_W-1:0] next_q;
  logic [HARQ_PAGE_W-1:0] link_rd_data_q;
  logic link_rd_q;

  logic check_ok;
  logic charge_valid;
  logic pop;
  logic pop_list;
  logic pop_valid;
  logic [HARQ_PAGE_W-1:0] pop_page;
  logic join_valid;
  logic join_chain;
  logic [QUEUE_W-1:0] join_queue;
  logic [HARQ_PAGE_W-1:0] join_head;
  logic [HARQ_PAGE_W-1:0] join_tail;
  logic [COUNT_W-1:0] join_count;
  logic link_rd_en;
  logic [HARQ_PAGE_W-1:0] link_rd_page;
  logic link_wr_en;
  logic [HARQ_PAGE_W-1:0] link_wr_page;
  logic [HARQ_PAGE_W-1:0] link_wr_next;
  logic [COUNT_W-1:0] free_pages;
  logic [COUNT_W-1:0] list_count;
  logic [COUNT_W-1:0] fresh_count;
  logic pop_chain_q;

  assign {quota_raw, quota_hold_raw, pages_raw, check_queue_raw, check_pages_raw, check_hold_raw, charge_raw, pop_raw,
          pop_queue_raw, join_raw, join_delay_raw, join_queue_raw, stale_data} = stim_i;

  // two queues, the first and the last, keep the bounded proof deep enough to reuse pages
  assign pop_queue = {QUEUE_W{pop_queue_raw}};
  assign join_queue = {QUEUE_W{join_queue_raw}};
  assign join_chain = join_queue_raw;

  // A quota write can land in any cycle, the one between a check and its charge included. The
  // hold bit only gives the random runs stretches of steady quotas.
  assign quota_now = quota_hold_raw ? quota_q : quota_raw;

  always_ff @(posedge clk_i) begin
    quota_q <= quota_now;
    if (!rst_ni) begin
      pages_q <= pages_raw;
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_quota
    assign quota[queue] = (HARQ_PAGE_W + 1)'(quota_now[queue]);
  end

  assign usable = (32'(pages_q) > PAGE_COUNT) ? COUNT_W'(PAGE_COUNT) : COUNT_W'(pages_q);

  always_comb begin
    credit_total = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      credit_total = credit_total + credit_q[queue];
    end
  end

  // pages popped and not joined back, counted rather than summed over the held flags, which
  // keeps the bounded proof out of a counting argument
  assign model_free = usable - taken_q;

  // quota and pool rule against the counts and the quota of this cycle
  assign check_need = {1'b0, used_q[check_queue]} + (COUNT_W + 1)'(check_pages);
  assign model_fits = (check_need <= (COUNT_W + 1)'(quota[check_queue]))
                   && (COUNT_W'(check_pages) <= model_free);

  // Random stimulus holds the request in one cycle of two and joins in one of eight, so a
  // reservation is often charged and popped while the other queue's chain still waits for its
  // join. The proof drives every bit freely, so its reach is unchanged.
  assign check_queue = check_hold_raw ? check_queue_q : {QUEUE_W{check_queue_raw}};
  assign check_pages = check_hold_raw ? check_pages_q : check_pages_raw;
  assign join_request = join_raw && (&join_delay_raw);

  // The sums of the check are registered, so a charge waits for a request held since the cycle
  // before, with no page moved and nothing charged or joined in that cycle, as the process table
  // holds its request.
  assign check_current = (check_queue == check_queue_q) && (check_pages == check_pages_q) && !moved_q;

  // One reservation at a time, its pages popped before the next, as the process table does. A
  // whole chain is joined once no page of it is still to come, in any cycle but a charge, a pop
  // included.
  assign charge_valid = charge_raw && check_ok && check_current && (credit_total == '0);
  assign pop = pop_raw && (credit_q[pop_queue] != '0);
  assign join_valid = join_request && !charge_valid && (chain_count_q[join_chain] != '0)
                   && (credit_q[join_queue] == '0)
                   && !(pop_pending_q && (pop_chain_q == join_chain));
  assign join_head = HARQ_PAGE_W'(chain_page_q[join_chain][0]);
  assign join_tail = HARQ_PAGE_W'(chain_page_q[join_chain][chain_count_q[join_chain][INDEX_W-1:0]-1'b1]);
  assign join_count = chain_count_q[join_chain];

  gdr_harq_alloc #(
      .PAGE_COUNT(PAGE_COUNT)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .harq_pages_i  (COUNT_W'(pages_q)),
      .quota_i       (quota),
      .check_queue_i (check_queue),
      .check_pages_i (check_pages),
      .check_ok_o    (check_ok),
      .charge_valid_i(charge_valid),
      .charge_queue_i(check_queue),
      .charge_pages_i(check_pages),
      .pop_i         (pop),
      .pop_valid_o   (pop_valid),
      .pop_page_o    (pop_page),
      .join_valid_i  (join_valid),
      .join_queue_i  (join_queue),
      .join_head_i   (join_head),
      .join_tail_i   (join_tail),
      .join_count_i  (join_count),
      .link_rd_en_o  (link_rd_en),
      .link_rd_page_o(link_rd_page),
      .link_rd_next_i(link_rd_data_q),
      .link_wr_en_o  (link_wr_en),
      .link_wr_page_o(link_wr_page),
      .link_wr_next_o(link_wr_next),
      .free_pages_o  (free_pages),
      .list_count_o  (list_count),
      .fresh_count_o (fresh_count)
  );

  // free list: the page goes first, then the chain is joined behind the pages left
  assign pop_list = pop && (list_len_q != '0);

  always_comb begin
    logic [COUNT_W-1:0] left;
    list_d = list_q;
    left   = list_len_q;
    if (pop_list) begin
      for (int unsigned index = 0; index + 1 < PAGE_COUNT; index++) begin
        list_d[index] = list_q[index+1];
      end
      left = left - 1'b1;
    end
    list_len_d = left;
    if (join_valid) begin
      for (int unsigned index = 0; index < PAGE_COUNT; index++) begin
        if ((COUNT_W'(index) >= left) && (COUNT_W'(index) < left + join_count)) begin
          list_d[index] = chain_page_q[join_chain][INDEX_W'(COUNT_W'(index)-left)];
        end
      end
      list_len_d = left + join_count;
    end
  end

  always_comb begin
    list_disjoint = 1'b1;
    for (int unsigned index = 0; index < PAGE_COUNT; index++) begin
      if ((COUNT_W'(index) < list_len_q) && held_q[list_q[index]]) begin
        list_disjoint = 1'b0;
      end
      for (int unsigned other = 0; other < index; other++) begin
        if ((COUNT_W'(index) < list_len_q) && (list_q[index] == list_q[other])) begin
          list_disjoint = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      credit_q <= '0;
      used_q <= '0;
      pop_pending_q <= 1'b0;
      pop_queue_q <= '0;
      pop_chain_q <= 1'b0;
      taken_q <= '0;
      check_queue_q <= '0;
      check_pages_q <= '0;
      moved_q <= 1'b0;
      model_need_q <= '0;
      model_pool_q <= 1'b0;
      chain_page_q <= '0;
      chain_count_q <= '0;
      chain_held_q <= '0;
      list_q <= '0;
      list_len_q <= '0;
      fresh_q <= '0;
      expect_page_q <= '0;
      link_rd_q <= 1'b0;
    end else begin
      check_queue_q <= check_queue;
      check_pages_q <= check_pages;
      moved_q <= charge_valid || pop || join_valid;
      model_need_q <= check_need;
      model_pool_q <= (COUNT_W'(check_pages) <= model_free);
      taken_q <= taken_q + COUNT_W'(pop) - (join_valid ? join_count : '0);
      pop_pending_q <= pop;
      link_rd_q <= link_rd_en;
      if (pop) begin
        pop_queue_q   <= pop_queue;
        pop_chain_q   <= pop_queue_raw;
        expect_page_q <= pop_list ? HARQ_PAGE_W'(list_q[0]) : HARQ_PAGE_W'(fresh_q);
        if (!pop_list) begin
          fresh_q <= fresh_q + 1'b1;
        end
      end
      list_q <= list_d;
      list_len_q <= list_len_d;

      // a page arriving is linked behind its chain's tail
      held_q <= (held_q & ~(join_valid ? chain_held_q[join_chain] : '0))
              | ((pop_valid && (32'(pop_page) < PAGE_COUNT)) ? PAGE_COUNT'(1) << pop_page : '0);
      if (pop_valid && (32'(pop_page) < PAGE_COUNT)) begin
        chain_page_q[pop_chain_q][chain_count_q[pop_chain_q][INDEX_W-1:0]] <= INDEX_W'(pop_page);
        chain_count_q[pop_chain_q] <= chain_count_q[pop_chain_q] + 1'b1;
        chain_held_q[pop_chain_q][INDEX_W'(pop_page)] <= 1'b1;
      end
      if (join_valid) begin
        chain_count_q[join_chain] <= '0;
        chain_held_q[join_chain]  <= '0;
      end

      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        credit_q[queue] <= credit_q[queue]
            + ((charge_valid && (check_queue == QUEUE_W'(queue))) ? COUNT_W'(check_pages) : '0)
            - COUNT_W'(pop && (pop_queue == QUEUE_W'(queue)));
        used_q[queue] <= used_q[queue]
            + ((charge_valid && (check_queue == QUEUE_W'(queue))) ? COUNT_W'(check_pages) : '0)
            - ((join_valid && (join_queue == QUEUE_W'(queue))) ? join_count : '0);
      end
    end
  end

  // table contents are not reset, and a read word is replaced by other readers after one cycle
  always_ff @(posedge clk_i) begin
    if (link_rd_en) begin
      link_rd_data_q <= (32'(link_rd_page) < PAGE_COUNT) ? next_q[INDEX_W'(link_rd_page)] : stale_data;
    end else begin
      link_rd_data_q <= stale_data;
    end
    if (pop_valid && (chain_count_q[pop_chain_q] != '0)) begin
      next_q[chain_page_q[pop_chain_q][chain_count_q[pop_chain_q][INDEX_W-1:0]-1'b1]] <= pop_page;
    end
    if (link_wr_en && (32'(link_wr_page) < PAGE_COUNT)) begin
      next_q[INDEX_W'(link_wr_page)] <= link_wr_next;
    end
  end

  // no page handed out twice, so no page sits in two chains
  `GDR_PROVE(p_pop_not_held,
             !pop_valid || ((32'(pop_page) < PAGE_COUNT) && !held_q[INDEX_W'(pop_page)]))
  `GDR_PROVE(p_pop_usable, !pop_valid || (COUNT_W'(pop_page) < usable))
  `GDR_PROVE(p_pop_follows, pop_valid == pop_pending_q)
  `GDR_PROVE(p_pop_order, !pop_valid || (pop_page == expect_page_q))
  `GDR_PROVE(p_free_count, free_pages == model_free)
  `GDR_PROVE(p_list_count, list_count == list_len_q)
  `GDR_PROVE(p_reservation_backed, credit_total <= free_pages)
  // the request of the cycle before, against the quota of this cycle
  `GDR_PROVE(p_check,
             check_ok == (model_pool_q && (model_need_q <= (COUNT_W + 1)'(quota[check_queue_q]))))

  // after every join no page is on the free list and in a chain at once
  `GDR_PROVE(p_list_disjoint, list_disjoint)
  `GDR_PROVE(p_link_read_head, !link_rd_en || (link_rd_page == HARQ_PAGE_W'(list_q[0])))
  `GDR_PROVE(
      p_link_write_tail,
      !link_wr_en || ((link_wr_page == HARQ_PAGE_W'(list_q[list_len_q[INDEX_W-1:0]-1'b1])) && (link_wr_next == join_head) && (list_len_q > COUNT_W'(pop_list))))
  `GDR_PROVE(p_link_write_free, !link_wr_en || !held_q[INDEX_W'(link_wr_page)])

  // a lowered quota may leave a queue above it, but no charge takes it there
  `GDR_PROVE(p_charge_within_quota,
             !charge_valid || (check_need <= (COUNT_W + 1)'(quota[check_queue])))

  `GDR_PROVE_COVER(c_all_held, held_q == '1)
  `GDR_PROVE_COVER(c_reuse, pop_valid && (list_count != '0))
  `GDR_PROVE_COVER(c_fresh_used_up, pop_valid && (fresh_count == usable))
  `GDR_PROVE_COVER(c_quota_refused, !check_ok && (COUNT_W'(check_pages) <= free_pages))
  // decisions that the quota of the cycle before would have reversed
  `GDR_PROVE_COVER(
      c_quota_lowered_at_charge,
      check_current && !model_fits && (COUNT_W'(check_pages) <= model_free) && (check_need <= (COUNT_W + 1)'(quota_q[check_queue])))
  `GDR_PROVE_COVER(c_quota_raised_at_charge,
                   charge_valid && (check_need > (COUNT_W + 1)'(quota_q[check_queue])))
  `GDR_PROVE_COVER(c_join_behind_list, link_wr_en)
  `GDR_PROVE_COVER(c_join_with_pop, join_valid && pop_list)
  `GDR_PROVE_COVER(c_join_takes_last, join_valid && pop_list && (list_len_q == COUNT_W'(1)))

endmodule
