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

    // page back, charged to its queue
    input logic                   push_valid_i,
    input logic [HARQ_PAGE_W-1:0] push_page_i,
    input logic [    QUEUE_W-1:0] push_queue_i,

    output logic [COUNT_W-1:0] free_pages_o,
    output logic [COUNT_W-1:0] ring_count_o,
    output logic [COUNT_W-1:0] fresh_count_o
);

  localparam int unsigned PTR_W = $clog2(PAGE_COUNT);
  localparam logic [COUNT_W-1:0] PAGE_LIMIT = COUNT_W'(PAGE_COUNT);

  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] ring_count_q;
  logic [COUNT_W-1:0] fresh_q;
  logic [HARQ_PAGE_W-1:0] fresh_page_q;
  logic from_ring_q;
  logic pop_valid_q;
  logic [COUNT_W-1:0] used_q[NUM_QUEUES];

  logic [COUNT_W-1:0] usable;
  logic [COUNT_W-1:0] fresh_left;
  logic pop_ring;
  logic [HARQ_PAGE_W-1:0] ring_rd_data;
  logic [COUNT_W:0] check_total;
  logic check_ok;
  logic check_ok_q;
  logic moved_q;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (32'(ptr) == PAGE_COUNT - 1) ? '0 : ptr + 1'b1;
  endfunction

  // pages never handed out come from a counter, so the list needs no fill pass after reset
  assign usable = (harq_pages_i > PAGE_LIMIT) ? PAGE_LIMIT : harq_pages_i;
  assign fresh_left = (usable > fresh_q) ? usable - fresh_q : '0;
  assign free_pages_o = ring_count_q + fresh_left;
  assign ring_count_o = ring_count_q;
  assign fresh_count_o = fresh_q;
  assign pop_ring = pop_i && (ring_count_q != '0);

  // The quota and pool check is registered for timing. The table engine holds the request from
  // the cycle it accepts it to its decision, and no page is handed out or charged in between.
  // A freeing walk may push pages meanwhile, which only makes the registered check conservative.
  assign check_total = {1'b0, used_q[check_queue_i]} + (COUNT_W + 1)'(check_pages_i);
  assign check_ok = (check_total <= (COUNT_W + 1)'(quota_i[check_queue_i]))
                 && (COUNT_W'(check_pages_i) <= free_pages_o);

  // freed pages
  gdr_ram_1r1w #(
      .WIDTH(HARQ_PAGE_W),
      .DEPTH(PAGE_COUNT)
  ) u_ring (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (pop_ring),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ring_rd_data),
      .wr_en_i  (push_valid_i),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_page_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      ring_count_q <= '0;
      fresh_q <= '0;
      fresh_page_q <= '0;
      from_ring_q <= 1'b0;
      pop_valid_q <= 1'b0;
      check_ok_q <= 1'b0;
      moved_q <= 1'b0;
    end else begin
      pop_valid_q <= pop_i;
      check_ok_q <= check_ok;
      moved_q <= charge_valid_i || pop_i;
      if (pop_i) begin
        from_ring_q <= pop_ring;
      end

      if (pop_ring) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end else if (pop_i) begin
        fresh_page_q <= HARQ_PAGE_W'(fresh_q);
        fresh_q <= fresh_q + 1'b1;
      end

      if (push_valid_i) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end

      if (push_valid_i && !pop_ring) begin
        ring_count_q <= ring_count_q + 1'b1;
      end else if (pop_ring && !push_valid_i) begin
        ring_count_q <= ring_count_q - 1'b1;
      end
    end
  end

  assign pop_valid_o = pop_valid_q;
  assign check_ok_o  = check_ok_q;
  assign pop_page_o  = from_ring_q ? ring_rd_data : fresh_page_q;

  // quota counts
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_used
    logic charge;
    logic release_page;

    assign charge = charge_valid_i && (charge_queue_i == QUEUE_W'(queue));
    assign release_page = push_valid_i && (push_queue_i == QUEUE_W'(queue));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        used_q[queue] <= '0;
      end else if (charge || release_page) begin
        used_q[queue] <= used_q[queue] + (charge ? COUNT_W'(charge_pages_i) : '0)
                       - COUNT_W'(release_page);
      end
    end

    `GDR_ASSERT(used_not_negative, release_page |-> (used_q[queue] != '0 || charge))
  end

  `GDR_ASSERT(pop_has_page, pop_i |-> (free_pages_o != '0))
  `GDR_ASSERT(ring_not_full, push_valid_i |-> (ring_count_q < PAGE_LIMIT || pop_ring))
  `GDR_ASSERT(
      charge_within_quota,
      charge_valid_i |-> ({1'b0, used_q[charge_queue_i]} + (COUNT_W + 1)'(charge_pages_i) <= (COUNT_W + 1)'(quota_i[charge_queue_i])))
  `GDR_ASSERT(fresh_in_range, fresh_q <= PAGE_LIMIT)
  `GDR_ASSERT(check_inputs_still, charge_valid_i |-> !moved_q)

endmodule
