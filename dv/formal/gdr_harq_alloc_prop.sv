`include "gdr_prove.svh"

module gdr_harq_alloc_prop
  import gdr_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = 8,
    localparam int unsigned COUNT_W = HARQ_PAGE_W + 1,
    localparam int unsigned INDEX_W = $clog2(PAGE_COUNT),
    localparam int unsigned CFG_W = 4,
    localparam int unsigned STIM_W = CFG_W * (NUM_QUEUES + 1) + CB_PAGE_W + 5 + INDEX_W
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic [NUM_QUEUES-1:0][CFG_W-1:0] quota_raw;
  logic [CFG_W-1:0] pages_raw;
  logic check_queue_raw;
  logic pop_queue_raw;
  logic [QUEUE_W-1:0] check_queue;
  logic [CB_PAGE_W-1:0] check_pages;
  logic charge_raw;
  logic pop_raw;
  logic [QUEUE_W-1:0] pop_queue;
  logic push_raw;
  logic [INDEX_W-1:0] push_index;

  // configuration, taken in reset and held
  logic [NUM_QUEUES-1:0][CFG_W-1:0] quota_q;
  logic [CFG_W-1:0] pages_q;
  logic [HARQ_PAGE_W:0] quota[NUM_QUEUES];
  logic [COUNT_W-1:0] usable;

  // pages held by chains and their queues, reservations not yet allocated
  logic [PAGE_COUNT-1:0] held_q;
  logic [PAGE_COUNT-1:0][QUEUE_W-1:0] owner_q;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] credit_q;
  logic [NUM_QUEUES-1:0][COUNT_W-1:0] used_q;
  logic pop_pending_q;
  logic [COUNT_W-1:0] taken_q;
  logic [QUEUE_W-1:0] pop_queue_q;
  logic [COUNT_W-1:0] credit_total;
  logic [COUNT_W-1:0] model_free;
  logic model_check_ok;
  logic model_check_ok_q;
  logic [QUEUE_W-1:0] check_queue_q;
  logic [CB_PAGE_W-1:0] check_pages_q;
  logic moved_q;
  logic check_current;

  logic check_ok;
  logic charge_valid;
  logic pop;
  logic pop_valid;
  logic [HARQ_PAGE_W-1:0] pop_page;
  logic push_valid;
  logic [HARQ_PAGE_W-1:0] push_page;
  logic [QUEUE_W-1:0] push_queue;
  logic [COUNT_W-1:0] free_pages;
  logic [COUNT_W-1:0] ring_count;
  logic [COUNT_W-1:0] fresh_count;

  assign {quota_raw, pages_raw, check_queue_raw, check_pages, charge_raw, pop_raw, pop_queue_raw,
          push_raw, push_index} = stim_i;

  // two queues, the first and the last, keep the bounded proof deep enough to reuse pages
  assign check_queue = {QUEUE_W{check_queue_raw}};
  assign pop_queue = {QUEUE_W{pop_queue_raw}};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quota_q <= quota_raw;
      pages_q <= pages_raw;
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_quota
    assign quota[queue] = (HARQ_PAGE_W + 1)'(quota_q[queue]);
  end

  assign usable = (32'(pages_q) > PAGE_COUNT) ? COUNT_W'(PAGE_COUNT) : COUNT_W'(pages_q);

  always_comb begin
    credit_total = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      credit_total = credit_total + credit_q[queue];
    end
  end

  // pages popped and not pushed back, counted rather than summed over the held
  // flags, which keeps the bounded proof out of a counting argument
  assign model_free = usable - taken_q;
  assign model_check_ok = ({1'b0, used_q[check_queue]} + (COUNT_W + 1)'(check_pages)
                           <= (COUNT_W + 1)'(quota[check_queue]))
                       && (COUNT_W'(check_pages) <= model_free);

  // The check is registered, so a charge waits for a request held since the cycle before, with
  // no page moved and nothing charged in that cycle, as the process table holds its request.
  assign check_current = (check_queue == check_queue_q) && (check_pages == check_pages_q) && !moved_q;

  // one reservation at a time, its pages popped before the next, as the process table does
  assign charge_valid = charge_raw && check_ok && check_current && (credit_total == '0);
  assign pop = pop_raw && (credit_q[pop_queue] != '0);
  assign push_valid = push_raw && held_q[push_index];
  assign push_page = HARQ_PAGE_W'(push_index);
  assign push_queue = owner_q[push_index];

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
      .push_valid_i  (push_valid),
      .push_page_i   (push_page),
      .push_queue_i  (push_queue),
      .free_pages_o  (free_pages),
      .ring_count_o  (ring_count),
      .fresh_count_o (fresh_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      owner_q <= '0;
      credit_q <= '0;
      used_q <= '0;
      pop_pending_q <= 1'b0;
      pop_queue_q <= '0;
      taken_q <= '0;
      model_check_ok_q <= 1'b0;
      check_queue_q <= '0;
      check_pages_q <= '0;
      moved_q <= 1'b0;
    end else begin
      model_check_ok_q <= model_check_ok;
      check_queue_q <= check_queue;
      check_pages_q <= check_pages;
      moved_q <= charge_valid || pop || push_valid;
      taken_q <= taken_q + COUNT_W'(pop) - COUNT_W'(push_valid);
      pop_pending_q <= pop;
      if (pop) begin
        pop_queue_q <= pop_queue;
      end
      if (pop_valid && (32'(pop_page) < PAGE_COUNT)) begin
        held_q[INDEX_W'(pop_page)] <= 1'b1;
        owner_q[INDEX_W'(pop_page)] <= pop_queue_q;
      end
      if (push_valid) begin
        held_q[push_index] <= 1'b0;
      end
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        credit_q[queue] <= credit_q[queue]
            + ((charge_valid && (check_queue == QUEUE_W'(queue))) ? COUNT_W'(check_pages) : '0)
            - COUNT_W'(pop && (pop_queue == QUEUE_W'(queue)));
        used_q[queue] <= used_q[queue]
            + ((charge_valid && (check_queue == QUEUE_W'(queue))) ? COUNT_W'(check_pages) : '0)
            - COUNT_W'(push_valid && (push_queue == QUEUE_W'(queue)));
      end
    end
  end

  // no page handed out twice, so no page sits in two chains
  `GDR_PROVE(p_pop_not_held, !pop_valid || ((32'(pop_page) < PAGE_COUNT) && !held_q[INDEX_W'(pop_page)]))
  `GDR_PROVE(p_pop_usable, !pop_valid || (COUNT_W'(pop_page) < usable))
  `GDR_PROVE(p_pop_follows, pop_valid == pop_pending_q)
  `GDR_PROVE(p_free_count, free_pages == model_free)
  `GDR_PROVE(p_reservation_backed, credit_total <= free_pages)
  `GDR_PROVE(p_check, check_ok == model_check_ok_q)

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_quota_checks
    `GDR_PROVE(p_quota, {1'b0, used_q[queue]} <= (COUNT_W + 1)'(quota[queue]))
  end

  `GDR_PROVE_COVER(c_all_held, held_q == '1)
  `GDR_PROVE_COVER(c_reuse, pop_valid && (ring_count != '0))
  `GDR_PROVE_COVER(c_fresh_used_up, pop_valid && (fresh_count == usable))
  `GDR_PROVE_COVER(c_quota_refused, !check_ok && (COUNT_W'(check_pages) <= free_pages))

endmodule
