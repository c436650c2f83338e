// gdr_harq_chain against its copy with row 19 applied, compared port by port from reset
module gdr_equiv_chain
  import gdr_pkg::*;
#(
    parameter  int unsigned PAGE_COUNT = 1024,
    parameter  int unsigned NUM_CTX    = 16,
    localparam int unsigned CTX_W      = $clog2(NUM_CTX),
    localparam int unsigned COUNT_W    = HARQ_PAGE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // read data of both next-page tables
    input logic [HARQ_PAGE_W:0] ram_data_i,

    input logic                                     walk_i,
    input logic                                     walk_from_ram_i,
    input logic [ HARQ_PAGE_W-1:0]                  walk_start_i,
    input logic [          CB_W:0]                  walk_skip_i,
    input logic [   CB_PAGE_W-1:0]                  cb_pages_i,
    input logic                                     flags_i,
    input logic                                     flags_set_i,
    input logic [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] flags_pages_i,
    input logic [   CB_PAGE_W-1:0]                  flags_count_i,
    input logic [MAX_CB_PAGES-1:0]                  flags_mask_i,
    input logic                                     append_i,
    input logic                                     append_link_i,
    input logic [ HARQ_PAGE_W-1:0]                  append_tail_i,
    input logic                                     pop_valid_i,
    input logic [ HARQ_PAGE_W-1:0]                  pop_page_i,
    input logic                                     detach_i,
    input logic [     QUEUE_W-1:0]                  detach_queue_i,
    input logic [ HARQ_PAGE_W-1:0]                  detach_head_i,
    input logic [ HARQ_PAGE_W-1:0]                  detach_tail_i,
    input logic [     COUNT_W-1:0]                  detach_count_i,
    input logic [     NUM_CTX-1:0]                  detach_mask_i,
    input logic                                     release_valid_i,
    input logic [       CTX_W-1:0]                  release_ctx_i,
    input logic                                     link_rd_en_i,
    input logic [ HARQ_PAGE_W-1:0]                  link_rd_page_i,
    input logic                                     link_wr_en_i,
    input logic [ HARQ_PAGE_W-1:0]                  link_wr_page_i,
    input logic [ HARQ_PAGE_W-1:0]                  link_wr_next_i
);

  typedef struct packed {
    logic                    pop;
    logic                    page_valid;
    logic [CB_PAGE_W-1:0]    page_slot;
    logic [HARQ_PAGE_W-1:0]  page;
    logic                    done;
    logic [MAX_CB_PAGES-1:0] mask;
    logic [HARQ_PAGE_W-1:0]  first_page;
    logic [HARQ_PAGE_W-1:0]  last_page;
    logic                    join_valid;
    logic [QUEUE_W-1:0]      join_queue;
    logic [HARQ_PAGE_W-1:0]  join_head;
    logic [HARQ_PAGE_W-1:0]  join_tail;
    logic [COUNT_W-1:0]      join_count;
    logic [HARQ_PAGE_W-1:0]  link_rd_next;
    logic [COUNT_W-1:0]      pending_pages;
  } chain_out_t;

  chain_out_t gold;
  chain_out_t gate;

  // the walk state in the state enum of gdr_harq_chain, which a hierarchical name cannot reach
  localparam logic [2:0] CH_WALK = 3'd1;

  // first cycle in reset
  logic start_q = 1'b1;

  always_ff @(posedge clk_i) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
  end

  gdr_harq_chain_gold #(
      .PAGE_COUNT(PAGE_COUNT),
      .NUM_CTX   (NUM_CTX)
  ) u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .walk_i         (walk_i),
      .walk_from_ram_i(walk_from_ram_i),
      .walk_start_i   (walk_start_i),
      .walk_skip_i    (walk_skip_i),
      .cb_pages_i     (cb_pages_i),
      .flags_i        (flags_i),
      .flags_set_i    (flags_set_i),
      .flags_pages_i  (flags_pages_i),
      .flags_count_i  (flags_count_i),
      .flags_mask_i   (flags_mask_i),
      .append_i       (append_i),
      .append_link_i  (append_link_i),
      .append_tail_i  (append_tail_i),
      .pop_o          (gold.pop),
      .pop_valid_i    (pop_valid_i),
      .pop_page_i     (pop_page_i),
      .page_valid_o   (gold.page_valid),
      .page_slot_o    (gold.page_slot),
      .page_o         (gold.page),
      .done_o         (gold.done),
      .mask_o         (gold.mask),
      .first_page_o   (gold.first_page),
      .last_page_o    (gold.last_page),
      .detach_i       (detach_i),
      .detach_queue_i (detach_queue_i),
      .detach_head_i  (detach_head_i),
      .detach_tail_i  (detach_tail_i),
      .detach_count_i (detach_count_i),
      .detach_mask_i  (detach_mask_i),
      .release_valid_i(release_valid_i),
      .release_ctx_i  (release_ctx_i),
      .join_valid_o   (gold.join_valid),
      .join_queue_o   (gold.join_queue),
      .join_head_o    (gold.join_head),
      .join_tail_o    (gold.join_tail),
      .join_count_o   (gold.join_count),
      .link_rd_en_i   (link_rd_en_i),
      .link_rd_page_i (link_rd_page_i),
      .link_rd_next_o (gold.link_rd_next),
      .link_wr_en_i   (link_wr_en_i),
      .link_wr_page_i (link_wr_page_i),
      .link_wr_next_i (link_wr_next_i),
      .pending_pages_o(gold.pending_pages)
  );

  gdr_harq_chain_gate #(
      .PAGE_COUNT(PAGE_COUNT),
      .NUM_CTX   (NUM_CTX)
  ) u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .walk_i         (walk_i),
      .walk_from_ram_i(walk_from_ram_i),
      .walk_start_i   (walk_start_i),
      .walk_skip_i    (walk_skip_i),
      .cb_pages_i     (cb_pages_i),
      .flags_i        (flags_i),
      .flags_set_i    (flags_set_i),
      .flags_pages_i  (flags_pages_i),
      .flags_count_i  (flags_count_i),
      .flags_mask_i   (flags_mask_i),
      .append_i       (append_i),
      .append_link_i  (append_link_i),
      .append_tail_i  (append_tail_i),
      .pop_o          (gate.pop),
      .pop_valid_i    (pop_valid_i),
      .pop_page_i     (pop_page_i),
      .page_valid_o   (gate.page_valid),
      .page_slot_o    (gate.page_slot),
      .page_o         (gate.page),
      .done_o         (gate.done),
      .mask_o         (gate.mask),
      .first_page_o   (gate.first_page),
      .last_page_o    (gate.last_page),
      .detach_i       (detach_i),
      .detach_queue_i (detach_queue_i),
      .detach_head_i  (detach_head_i),
      .detach_tail_i  (detach_tail_i),
      .detach_count_i (detach_count_i),
      .detach_mask_i  (detach_mask_i),
      .release_valid_i(release_valid_i),
      .release_ctx_i  (release_ctx_i),
      .join_valid_o   (gate.join_valid),
      .join_queue_o   (gate.join_queue),
      .join_head_o    (gate.join_head),
      .join_tail_o    (gate.join_tail),
      .join_count_o   (gate.join_count),
      .link_rd_en_i   (link_rd_en_i),
      .link_rd_page_i (link_rd_page_i),
      .link_rd_next_o (gate.link_rd_next),
      .link_wr_en_i   (link_wr_en_i),
      .link_wr_page_i (link_wr_page_i),
      .link_wr_next_i (link_wr_next_i),
      .pending_pages_o(gate.pending_pages)
  );

  // next-page table cut
  always_comb begin
    assert (u_gold.ram_rd_en == u_gate.ram_rd_en);
    assert (!u_gold.ram_rd_en || (u_gold.ram_rd_addr == u_gate.ram_rd_addr));
    assert (u_gold.ram_wr_en == u_gate.ram_wr_en);
    assert (!u_gold.ram_wr_en || (u_gold.ram_wr_addr == u_gate.ram_wr_addr));
    assert (!u_gold.ram_wr_en || (u_gold.ram_wr_data == u_gate.ram_wr_data));
  end

  // registers without reset start equal
  always_comb begin
    if (start_q) begin
      assume (u_gold.ptr_q == u_gate.ptr_q);
      assume (u_gold.tail_q == u_gate.tail_q);
      assume (u_gold.first_q == u_gate.first_q);
      assume (u_gold.tail_written_q == u_gate.tail_written_q);
      assume (u_gold.now_queue_q == u_gate.now_queue_q);
      assume (u_gold.now_head_q == u_gate.now_head_q);
      assume (u_gold.now_tail_q == u_gate.now_tail_q);
      assume (u_gold.now_count_q == u_gate.now_count_q);
      for (int slot = 0; slot < NUM_CTX; slot++) begin
        assume (u_gold.slot_queue_q[slot] == u_gate.slot_queue_q[slot]);
        assume (u_gold.slot_head_q[slot] == u_gate.slot_head_q[slot]);
        assume (u_gold.slot_tail_q[slot] == u_gate.slot_tail_q[slot]);
        assume (u_gold.slot_count_q[slot] == u_gate.slot_count_q[slot]);
        assume (u_gold.slot_mask_q[slot] == u_gate.slot_mask_q[slot]);
      end
    end
  end

  // outputs
  always_comb begin
    assert (gold == gate);
  end

  // Every register but collect_q matches. A skip keeps the page slot at zero, so the only
  // difference, a collect flag raised while skipping, indexes the mask below its first bit.
  always_comb begin
    assert (u_gold.state_q == u_gate.state_q);
    assert (u_gold.ptr_q == u_gate.ptr_q);
    assert (u_gold.from_ram_q == u_gate.from_ram_q);
    assert (u_gold.skip_q == u_gate.skip_q);
    assert (u_gold.in_block_q == u_gate.in_block_q);
    assert (u_gold.slot_q == u_gate.slot_q);
    assert (u_gold.mask_q == u_gate.mask_q);
    assert (u_gold.cb_pages_q == u_gate.cb_pages_q);
    assert (u_gold.set_q == u_gate.set_q);
    assert (u_gold.link_q == u_gate.link_q);
    assert (u_gold.tail_q == u_gate.tail_q);
    assert (u_gold.first_q == u_gate.first_q);
    assert (u_gold.slot_valid_q == u_gate.slot_valid_q);
    assert (u_gold.pending_pages_q == u_gate.pending_pages_q);
    assert (u_gold.tail_written_q == u_gate.tail_written_q);
    assert (u_gold.done_q == u_gate.done_q);
    assert (u_gold.now_q == u_gate.now_q);
    assert (u_gold.now_queue_q == u_gate.now_queue_q);
    assert (u_gold.now_head_q == u_gate.now_head_q);
    assert (u_gold.now_tail_q == u_gate.now_tail_q);
    assert (u_gold.now_count_q == u_gate.now_count_q);
    for (int slot = 0; slot < NUM_CTX; slot++) begin
      assert (u_gold.slot_queue_q[slot] == u_gate.slot_queue_q[slot]);
      assert (u_gold.slot_head_q[slot] == u_gate.slot_head_q[slot]);
      assert (u_gold.slot_tail_q[slot] == u_gate.slot_tail_q[slot]);
      assert (u_gold.slot_count_q[slot] == u_gate.slot_count_q[slot]);
      assert (u_gold.slot_mask_q[slot] == u_gate.slot_mask_q[slot]);
    end
    assert ((u_gold.state_q != CH_WALK) || (u_gold.skip_q == '0) || (u_gold.slot_q == '0));
    assert ((u_gold.collect_q == u_gate.collect_q)
            || ((u_gold.state_q == CH_WALK) && (u_gold.slot_q == '0)));
  end

endmodule
