`include "gdr_assert.svh"

module gdr_harq_ahead_share
  import gdr_pkg::*;
#(
    parameter  int unsigned PAGES = 24,
    localparam int unsigned BUF_W = $clog2(PAGES)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [NUM_QUEUES-1:0][7:0] weight_i,

    // queues with jobs not yet picked or with entries
    input logic [NUM_QUEUES-1:0] busy_i,

    // staged entry, held in the allocation step
    input logic               alloc_i,
    input logic [QUEUE_W-1:0] stage_queue_i,
    input logic [CB_PAGE_W:0] need_i,
    input logic               take_i,

    // pages leaving a queue
    input logic               sent_valid_i,
    input logic [QUEUE_W-1:0] sent_queue_i,
    input logic               release_valid_i,
    input logic [QUEUE_W-1:0] release_queue_i,
    input logic [CB_PAGE_W:0] release_pages_i,

    // pages the entries of each queue hold, for the assertion
    input logic [NUM_QUEUES-1:0][BUF_W:0] held_i,

    // the check below holds for the staged entry
    output logic decided_o,
    output logic share_ok_o
);

  localparam int unsigned TOTAL_W = 8 + QUEUE_W;
  localparam int unsigned SHARE_W = BUF_W + 2 + TOTAL_W;
  localparam int unsigned GROUPS = NUM_QUEUES / 4;
  localparam int unsigned GROUP_W = 8 + 2;

  logic [BUF_W:0] queue_pages_q[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] busy;
  logic [7:0] weight[NUM_QUEUES];
  logic [7:0] busy_weight_q[NUM_QUEUES];
  logic [GROUP_W-1:0] group_weight_q[GROUPS];
  logic [TOTAL_W-1:0] weight_total_q;
  logic [BUF_W+1:0] want_q;
  logic held_none_q;
  logic [SHARE_W-1:0] limit_q;
  logic alloc_seen_q;
  logic share_ok_q;
  logic share_fresh_q;

  // pages that leave a queue are subtracted a cycle late, for timing, which only overstates them
  logic sent_late_q;
  logic [QUEUE_W-1:0] sent_queue_q;
  logic release_late_q;
  logic [QUEUE_W-1:0] release_queue_q;
  logic [CB_PAGE_W:0] release_pages_q;

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic page_taken;
    logic page_sent;
    logic page_released;
    logic [BUF_W:0] leaving;

    assign page_taken = take_i && (stage_queue_i == QUEUE_W'(queue));
    assign page_sent = sent_late_q && (sent_queue_q == QUEUE_W'(queue));
    assign page_released = release_late_q && (release_queue_q == QUEUE_W'(queue));
    assign busy[queue] = busy_i[queue] || (queue_pages_q[queue] != '0);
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

    assign leaving = (page_sent ? (BUF_W + 1)'(1) : '0)
                   + (page_released ? (BUF_W + 1)'(release_pages_q) : '0);

    `GDR_ASSERT(queue_pages_match, queue_pages_q[queue] == held_i[queue] + leaving)
  end

  // A queue takes buffer pages only up to its weight's share of the buffer among the busy queues,
  // (pages + need) * total weight <= PAGES * weight, and a queue that holds no pages may always
  // take one job. The weight sum takes three register stages and the check two, and the check
  // counts only once the entry has waited in the allocation step for both. Late figures are safe
  // because the pages of the staged queue only fall while it waits there.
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
      sent_late_q <= 1'b0;
      sent_queue_q <= '0;
      release_late_q <= 1'b0;
      release_queue_q <= '0;
      release_pages_q <= '0;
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

      want_q <= (BUF_W + 2)'(queue_pages_q[stage_queue_i]) + (BUF_W + 2)'(need_i);
      held_none_q <= (queue_pages_q[stage_queue_i] == '0);
      limit_q <= SHARE_W'(PAGES) * SHARE_W'(weight[stage_queue_i]);
      alloc_seen_q <= alloc_i;
      share_ok_q <= held_none_q || (SHARE_W'(want_q) * SHARE_W'(weight_total_q) <= limit_q);
      share_fresh_q <= alloc_seen_q && alloc_i;

      sent_late_q <= sent_valid_i;
      sent_queue_q <= sent_queue_i;
      release_late_q <= release_valid_i;
      release_queue_q <= release_queue_i;
      release_pages_q <= release_pages_i;
    end
  end

  assign decided_o  = share_fresh_q;
  assign share_ok_o = share_ok_q;

endmodule
