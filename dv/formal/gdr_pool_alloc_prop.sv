`include "gdr_prove.svh"

module gdr_pool_alloc_prop
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = 4,
    parameter int unsigned PREFETCH = 2,
    localparam int unsigned CHAINS = 2,
    localparam int unsigned INDEX_W = $clog2(PAGE_COUNT),
    localparam int unsigned STIM_W = 6 + INDEX_W
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic                    pop_raw;
  logic                    pop_chain;
  logic                    splice_raw;
  logic                    splice_chain;
  logic                    next_raw;
  logic                    unused_stim;
  logic [     INDEX_W-1:0] next_index;

  logic                    pop_valid;
  logic [ POOL_PAGE_W-1:0] pop_page;
  logic                    pop;
  logic                    splice_valid;
  logic                    link_valid;
  logic [ POOL_PAGE_W-1:0] link_page;
  logic                    next_valid;
  logic                    next_ready;
  logic                    next_rsp_valid;
  logic [ POOL_PAGE_W-1:0] next_rsp_page;
  logic [ POOL_USED_W-1:0] free_pages;

  // chains held by the environment, built page by page and returned whole
  logic [CHAINS-1:0] open_q;
  logic [CHAINS-1:0][POOL_PAGE_W-1:0] head_q;
  logic [CHAINS-1:0][POOL_PAGE_W-1:0] tail_q;
  logic [CHAINS-1:0][CHAIN_PAGES_W-1:0] length_q;
  logic [CHAINS-1:0][PAGE_COUNT-1:0] member_q;
  logic [PAGE_COUNT-1:0] held;
  logic [PAGE_COUNT-1:0] has_next_q;
  logic [PAGE_COUNT-1:0][POOL_PAGE_W-1:0] next_q;
  logic [POOL_USED_W-1:0] taken_q;
  logic granted_q;
  logic [POOL_PAGE_W-1:0] expected_next_q;
  logic [2:0] starved_q;

  assign {pop_raw, pop_chain, splice_raw, splice_chain, next_raw, unused_stim, next_index} = stim_i;

  assign held = member_q[0] | member_q[1];
  assign pop = pop_raw && pop_valid;
  assign link_valid = pop && open_q[pop_chain];
  assign link_page = tail_q[pop_chain];

  // a chain is returned in a cycle that does not add to it
  assign splice_valid = splice_raw && open_q[splice_chain] && !(pop && (pop_chain == splice_chain));
  assign next_valid = next_raw && held[next_index] && has_next_q[next_index];

  gdr_pool_alloc #(
      .PAGE_COUNT(PAGE_COUNT),
      .PREFETCH  (PREFETCH)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pop_valid_o     (pop_valid),
      .pop_page_o      (pop_page),
      .pop_i           (pop),
      .splice_valid_i  (splice_valid),
      .splice_head_i   (head_q[splice_chain]),
      .splice_tail_i   (tail_q[splice_chain]),
      .splice_pages_i  (length_q[splice_chain]),
      .link_valid_i    (link_valid),
      .link_page_i     (link_page),
      .link_next_i     (pop_page),
      .next_req_valid_i(next_valid),
      .next_req_ready_o(next_ready),
      .next_req_page_i (POOL_PAGE_W'(next_index)),
      .next_rsp_valid_o(next_rsp_valid),
      .next_rsp_page_o (next_rsp_page),
      .free_pages_o    (free_pages)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      length_q <= '0;
      member_q <= '0;
      has_next_q <= '0;
      taken_q <= '0;
      granted_q <= 1'b0;
      starved_q <= '0;
    end else begin
      taken_q <= taken_q + POOL_USED_W'(pop)
          - (splice_valid ? POOL_USED_W'(length_q[splice_chain]) : '0);
      granted_q <= next_valid && next_ready;
      starved_q <= ((free_pages != '0) && !pop_valid) ? starved_q + 1'b1 : '0;

      if (splice_valid) begin
        open_q[splice_chain] <= 1'b0;
        member_q[splice_chain] <= '0;
        has_next_q <= has_next_q & ~member_q[splice_chain];
      end

      if (pop) begin
        open_q[pop_chain] <= 1'b1;
        tail_q[pop_chain] <= pop_page;
        if (32'(pop_page) < PAGE_COUNT) begin
          member_q[pop_chain][INDEX_W'(pop_page)] <= 1'b1;
        end
        if (open_q[pop_chain]) begin
          length_q[pop_chain] <= length_q[pop_chain] + 1'b1;
          has_next_q[INDEX_W'(link_page)] <= 1'b1;
        end else begin
          head_q[pop_chain] <= pop_page;
          length_q[pop_chain] <= CHAIN_PAGES_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_valid) begin
      next_q[INDEX_W'(link_page)] <= pop_page;
    end
    if (next_valid && next_ready) begin
      expected_next_q <= next_q[next_index];
    end
  end

  // no page handed out while a chain holds it, so no page sits in two chains
  `GDR_PROVE(p_pop_not_held, !pop_valid || ((32'(pop_page) < PAGE_COUNT) && !held[INDEX_W'(pop_page)]))
  `GDR_PROVE(p_free_count, free_pages == POOL_USED_W'(PAGE_COUNT) - taken_q)
  `GDR_PROVE(p_next_follows, next_rsp_valid == granted_q)
  `GDR_PROVE(p_next_page, !next_rsp_valid || (next_rsp_page == expected_next_q))
  `GDR_PROVE(p_pop_progress, starved_q < 3'd4)

  `GDR_PROVE_COVER(c_all_held, held == '1)
  `GDR_PROVE_COVER(c_reuse_after_splice, pop && (taken_q != '0) && (free_pages < POOL_USED_W'(PAGE_COUNT)))
  `GDR_PROVE_COVER(c_long_splice, splice_valid && (length_q[splice_chain] > CHAIN_PAGES_W'(2)))

endmodule
