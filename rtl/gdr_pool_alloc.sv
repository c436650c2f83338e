`include "gdr_assert.svh"

module gdr_pool_alloc
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = POOL_PAGES,
    parameter int unsigned PREFETCH   = 4
) (
    input logic clk_i,
    // sampled by disable iff in the hold assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // free pages, taken one per cycle
    output logic                   pop_valid_o,
    output logic [POOL_PAGE_W-1:0] pop_page_o,
    input  logic                   pop_i,

    // chains returned to the free list, one per cycle
    input logic                     splice_valid_i,
    input logic [  POOL_PAGE_W-1:0] splice_head_i,
    input logic [  POOL_PAGE_W-1:0] splice_tail_i,
    input logic [CHAIN_PAGES_W-1:0] splice_pages_i,

    // next-page link written when a chain grows
    input logic                   link_valid_i,
    input logic [POOL_PAGE_W-1:0] link_page_i,
    input logic [POOL_PAGE_W-1:0] link_next_i,

    // next-page lookup for the read path, one cycle latency
    input  logic                   next_req_valid_i,
    output logic                   next_req_ready_o,
    input  logic [POOL_PAGE_W-1:0] next_req_page_i,
    output logic                   next_rsp_valid_o,
    output logic [POOL_PAGE_W-1:0] next_rsp_page_o,

    output logic [POOL_USED_W-1:0] free_pages_o
);

  localparam int unsigned FIFO_CNT_W = $clog2(PREFETCH + 1);

  logic [POOL_USED_W-1:0] seq_ptr_q;
  logic [POOL_PAGE_W-1:0] head_q;
  logic [POOL_PAGE_W-1:0] tail_q;
  logic [POOL_USED_W-1:0] len_q;
  logic                   head_pend_q;
  logic                   rd_next_q;
  logic                   lvt_sel_q;
  logic [ PAGE_COUNT-1:0] lvt_q;

  logic [POOL_PAGE_W-1:0] link_rd_data;
  logic [POOL_PAGE_W-1:0] splice_rd_data;
  logic [POOL_PAGE_W-1:0] rd_page;
  logic [POOL_PAGE_W-1:0] cur_head;
  logic                   rd_en;
  logic [POOL_PAGE_W-1:0] rd_addr;
  logic                   splice_wr;

  logic                   push_ready;
  logic [ FIFO_CNT_W-1:0] fifo_count;
  logic                   seq_left;
  logic                   want_seq;
  logic                   want_list;
  logic                   list_needs_read;
  logic                   grant_next;
  logic                   refill_list;
  logic                   push;
  logic [POOL_PAGE_W-1:0] push_page;
  logic [POOL_USED_W-1:0] len_after_pop;

  // next-page banks for chain links and splice links
  gdr_ram_1r1w #(
      .WIDTH(POOL_PAGE_W),
      .DEPTH(PAGE_COUNT)
  ) u_link_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(link_rd_data),
      .wr_en_i  (link_valid_i),
      .wr_addr_i(link_page_i),
      .wr_data_i(link_next_i)
  );

  gdr_ram_1r1w #(
      .WIDTH(POOL_PAGE_W),
      .DEPTH(PAGE_COUNT)
  ) u_splice_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(splice_rd_data),
      .wr_en_i  (splice_wr),
      .wr_addr_i(tail_q),
      .wr_data_i(splice_head_i)
  );

  assign rd_page = lvt_sel_q ? splice_rd_data : link_rd_data;
  assign cur_head = head_pend_q ? rd_page : head_q;

  // prefetch of free pages
  assign seq_left = (seq_ptr_q != POOL_USED_W'(PAGE_COUNT));
  assign want_seq = push_ready && seq_left;
  assign want_list = push_ready && !seq_left && (len_q != '0);
  assign list_needs_read = want_list && (len_q > POOL_USED_W'(1));

  // the read path yields while the prefetch runs low, so a beat never finds it empty
  assign grant_next = next_req_valid_i && (!list_needs_read || (32'(fifo_count) >= 2));
  assign refill_list = want_list && !(list_needs_read && grant_next);
  assign push = want_seq || refill_list;
  assign push_page = want_seq ? seq_ptr_q[POOL_PAGE_W-1:0] : cur_head;

  assign rd_en = (refill_list && list_needs_read) || grant_next;
  assign rd_addr = grant_next ? next_req_page_i : cur_head;
  assign next_req_ready_o = grant_next;

  assign len_after_pop = len_q - POOL_USED_W'(refill_list);
  assign splice_wr = splice_valid_i && (len_after_pop != '0);

  gdr_fifo #(
      .WIDTH(POOL_PAGE_W),
      .DEPTH(PREFETCH)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(push),
      .push_ready_o(push_ready),
      .push_data_i (push_page),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_i),
      .pop_data_o  (pop_page_o),
      .count_o     (fifo_count)
  );

  // free list registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_ptr_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      len_q <= '0;
      head_pend_q <= 1'b0;
    end else begin
      seq_ptr_q <= seq_ptr_q + POOL_USED_W'(want_seq);
      len_q <= len_after_pop + (splice_valid_i ? POOL_USED_W'(splice_pages_i) : '0);

      if (splice_valid_i && (len_after_pop == '0)) begin
        head_q <= splice_head_i;
        head_pend_q <= 1'b0;
      end else if (refill_list) begin
        head_pend_q <= list_needs_read;
      end else if (head_pend_q) begin
        head_q <= rd_page;
        head_pend_q <= 1'b0;
      end

      if (splice_valid_i) begin
        tail_q <= splice_tail_i;
      end
    end
  end

  // newest link bank per page
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lvt_q <= '0;
      lvt_sel_q <= 1'b0;
      rd_next_q <= 1'b0;
    end else begin
      if (link_valid_i) begin
        lvt_q[link_page_i] <= 1'b0;
      end
      if (splice_wr) begin
        lvt_q[tail_q] <= 1'b1;
      end
      if (rd_en) begin
        lvt_sel_q <= lvt_q[rd_addr];
      end
      rd_next_q <= grant_next;
    end
  end

  assign next_rsp_valid_o = rd_next_q;
  assign next_rsp_page_o = rd_page;
  assign free_pages_o = POOL_USED_W'(PAGE_COUNT) - seq_ptr_q + len_q + POOL_USED_W'(fifo_count);

  `GDR_ASSERT(page_count_fits, PAGE_COUNT <= (1 << POOL_PAGE_W))
  `GDR_ASSERT(pop_only_when_valid, pop_i |-> pop_valid_o)
  `GDR_ASSERT(splice_not_empty, splice_valid_i |-> (splice_pages_i != '0))
  `GDR_ASSERT(link_and_splice_apart, (link_valid_i && splice_wr) |-> (link_page_i != tail_q))
  `GDR_ASSERT(read_not_splice_target, (rd_en && splice_wr) |-> (rd_addr != tail_q))
  `GDR_ASSERT(free_in_range, 32'(free_pages_o) <= PAGE_COUNT)
  `GDR_ASSERT_KNOWN(pop_valid_known, pop_valid_o)
  `GDR_ASSERT_KNOWN(next_rsp_known, next_rsp_valid_o)

endmodule
