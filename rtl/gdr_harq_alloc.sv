`include "gdr_assert.svh"

module gdr_harq_alloc
  import gdr_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = 1024,
    localparam int unsigned COUNT_W = HARQ_PAGE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  COUNT_W-1:0] harq_pages_i,
    input logic [HARQ_PAGE_W:0] quota_i     [NUM_QUEUES],

    // reservation check
    input  logic [  QUEUE_W-1:0] check_queue_i,
    input  logic [CB_PAGE_W-1:0] check_pages_i,
    output logic                 check_ok_o,

    input logic                 charge_valid_i,
    input logic [  QUEUE_W-1:0] charge_queue_i,
    input logic [CB_PAGE_W-1:0] charge_pages_i,

    // page out, one cycle after the pop
    input  logic                   pop_i,
    output logic                   pop_valid_o,
    output logic [HARQ_PAGE_W-1:0] pop_page_o,

    // whole chain back, uncharged from its queue
    input logic                   join_valid_i,
    input logic [    QUEUE_W-1:0] join_queue_i,
    input logic [HARQ_PAGE_W-1:0] join_head_i,
    input logic [HARQ_PAGE_W-1:0] join_tail_i,
    input logic [    COUNT_W-1:0] join_count_i,

    // free-list links in the next-page table, read data one cycle after the read
    output logic                   link_rd_en_o,
    output logic [HARQ_PAGE_W-1:0] link_rd_page_o,
    input  logic [HARQ_PAGE_W-1:0] link_rd_next_i,
    output logic                   link_wr_en_o,
    output logic [HARQ_PAGE_W-1:0] link_wr_page_o,
    output logic [HARQ_PAGE_W-1:0] link_wr_next_o,

    output logic [COUNT_W-1:0] free_pages_o,
    output logic [COUNT_W-1:0] list_count_o,
    output logic [COUNT_W-1:0] fresh_count_o
);

  localparam logic [COUNT_W-1:0] PAGE_LIMIT = COUNT_W'(PAGE_COUNT);

  logic [COUNT_W-1:0] list_count_q;
  logic [HARQ_PAGE_W-1:0] head_q;
  logic [HARQ_PAGE_W-1:0] tail_q;
  logic head_from_link_q;
  logic [COUNT_W-1:0] fresh_q;
  logic [HARQ_PAGE_W-1:0] pop_page_q;
  logic pop_valid_q;
  logic [COUNT_W-1:0] used_q[NUM_QUEUES];

  logic [COUNT_W-1:0] usable;
  logic [COUNT_W-1:0] fresh_left;
  logic [HARQ_PAGE_W-1:0] head;
  logic pop_list;
  logic list_left;
  logic [COUNT_W:0] check_total;
  logic pool_ok;
  logic pool_ok_q;
  logic [COUNT_W:0] check_total_q;
  logic [QUEUE_W-1:0] check_queue_q;
  logic moved_q;

  // pages never handed out come from a counter, so the list needs no fill pass after reset
  assign usable = (harq_pages_i > PAGE_LIMIT) ? PAGE_LIMIT : harq_pages_i;
  assign fresh_left = (usable > fresh_q) ? usable - fresh_q : '0;
  assign free_pages_o = list_count_q + fresh_left;
  assign list_count_o = list_count_q;
  assign fresh_count_o = fresh_q;

  // The sums of the check are registered for timing. The table engine holds the request from
  // the cycle it accepts it to its decision, and no page is handed out, charged or joined in
  // between. The quota is compared in the decision cycle instead, because a register write can
  // change it in between and the decision must not follow the quota of the cycle before.
  assign check_total = {1'b0, used_q[check_queue_i]} + (COUNT_W + 1)'(check_pages_i);
  assign pool_ok = (COUNT_W'(check_pages_i) <= free_pages_o);
  assign check_ok_o = pool_ok_q && (check_total_q <= (COUNT_W + 1)'(quota_i[check_queue_q]));

  // The head after a pop is the link read in the pop cycle, taken straight from the table
  // until it is registered.
  assign head = head_from_link_q ? link_rd_next_i : head_q;
  assign pop_list = pop_i && (list_count_q != '0);
  assign list_left = (list_count_q != COUNT_W'(pop_list));

  assign link_rd_en_o = pop_list;
  assign link_rd_page_o = head;

  // The page goes first, so a chain joined as the last page leaves becomes the whole list and
  // the entry of the page handed out is not written.
  assign link_wr_en_o = join_valid_i && list_left;
  assign link_wr_page_o = tail_q;
  assign link_wr_next_o = join_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_count_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      head_from_link_q <= 1'b0;
      fresh_q <= '0;
      pop_page_q <= '0;
      pop_valid_q <= 1'b0;
      pool_ok_q <= 1'b0;
      check_total_q <= '0;
      check_queue_q <= '0;
      moved_q <= 1'b0;
    end else begin
      pop_valid_q <= pop_i;
      pool_ok_q <= pool_ok;
      check_total_q <= check_total;
      check_queue_q <= check_queue_i;
      moved_q <= charge_valid_i || pop_i || join_valid_i;

      if (pop_list) begin
        pop_page_q <= head;
      end else if (pop_i) begin
        pop_page_q <= HARQ_PAGE_W'(fresh_q);
        fresh_q <= fresh_q + 1'b1;
      end

      list_count_q <= list_count_q - COUNT_W'(pop_list) + (join_valid_i ? join_count_i : '0);

      if (join_valid_i && !list_left) begin
        head_q <= join_head_i;
        head_from_link_q <= 1'b0;
      end else if (pop_list) begin
        head_from_link_q <= 1'b1;
      end else if (head_from_link_q) begin
        head_q <= link_rd_next_i;
        head_from_link_q <= 1'b0;
      end

      if (join_valid_i) begin
        tail_q <= join_tail_i;
      end
    end
  end

  assign pop_valid_o = pop_valid_q;
  assign pop_page_o  = pop_page_q;

  // quota counts
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_used
    logic charge;
    logic uncharge;

    assign charge   = charge_valid_i && (charge_queue_i == QUEUE_W'(queue));
    assign uncharge = join_valid_i && (join_queue_i == QUEUE_W'(queue));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        used_q[queue] <= '0;
      end else if (charge) begin
        used_q[queue] <= used_q[queue] + COUNT_W'(charge_pages_i);
      end else if (uncharge) begin
        used_q[queue] <= used_q[queue] - join_count_i;
      end
    end

    `GDR_ASSERT(used_not_negative, uncharge |-> (used_q[queue] >= join_count_i))
  end

  `GDR_ASSERT(pop_has_page, pop_i |-> (free_pages_o != '0))
  `GDR_ASSERT(join_not_empty, join_valid_i |-> (join_count_i != '0))
  `GDR_ASSERT(
      list_in_range,
      join_valid_i |-> ({1'b0, list_count_q} + (COUNT_W + 1)'(join_count_i) <= (COUNT_W + 1)'(PAGE_LIMIT)))
  `GDR_ASSERT(join_apart_from_charge, !(join_valid_i && charge_valid_i))
  `GDR_ASSERT(
      charge_within_quota,
      charge_valid_i |-> ({1'b0, used_q[charge_queue_i]} + (COUNT_W + 1)'(charge_pages_i) <= (COUNT_W + 1)'(quota_i[charge_queue_i])))
  `GDR_ASSERT(fresh_in_range, fresh_q <= PAGE_LIMIT)
  `GDR_ASSERT(check_inputs_still, charge_valid_i |-> !moved_q)

endmodule
