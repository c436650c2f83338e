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

  // induction invariants, read from the allocator by hierarchical names
  logic [PAGE_COUNT-1:0][POOL_PAGE_W-1:0] link_word;
  logic [PAGE_COUNT-1:0][POOL_PAGE_W-1:0] splice_word;
  logic [PREFETCH-1:0][POOL_PAGE_W-1:0] fifo_word;
  logic [PAGE_COUNT-1:0][POOL_PAGE_W-1:0] list_page;
  logic [PREFETCH-1:0][POOL_PAGE_W-1:0] fifo_page;
  logic [CHAINS-1:0][PAGE_COUNT-1:0][POOL_PAGE_W-1:0] chain_page;
  logic [POOL_USED_W-1:0] seq_ptr;
  logic [POOL_USED_W-1:0] list_length;
  logic [POOL_USED_W-1:0] fifo_count;
  logic [POOL_USED_W-1:0] held_count;
  logic pages_placed;
  logic pages_in_range;
  logic list_tail_ok;
  logic fifo_pointers_ok;
  logic chains_ok;
  logic links_ok;

  for (genvar page = 0; page < PAGE_COUNT; page++) begin : g_words
    assign link_word[page] = u_dut.u_link_ram.g_flops.mem[page];
    assign splice_word[page] = u_dut.u_splice_ram.g_flops.mem[page];
  end

  for (genvar entry = 0; entry < PREFETCH; entry++) begin : g_fifo_words
    assign fifo_word[entry] = u_dut.u_prefetch.mem_q[entry];
  end

  assign seq_ptr = u_dut.seq_ptr_q;
  assign list_length = u_dut.len_q;
  assign fifo_count = POOL_USED_W'(u_dut.u_prefetch.count_q);
  assign held_count = POOL_USED_W'($countones(held));

  // the free list as the allocator will walk it, and the prefetched pages in pop order
  always_comb begin
    logic [POOL_PAGE_W-1:0] page;
    page = u_dut.cur_head;
    for (int unsigned step = 0; step < PAGE_COUNT; step++) begin
      list_page[step] = page;
      page = u_dut.lvt_q[INDEX_W'(page)] ? splice_word[INDEX_W'(page)] : link_word[INDEX_W'(page)];
    end
    for (int unsigned entry = 0; entry < PREFETCH; entry++) begin
      fifo_page[entry] = fifo_word[(32'(u_dut.u_prefetch.rd_ptr_q) + entry) % PREFETCH];
    end
    for (int unsigned chain = 0; chain < CHAINS; chain++) begin
      page = head_q[chain];
      for (int unsigned step = 0; step < PAGE_COUNT; step++) begin
        chain_page[chain][step] = page;
        page = next_q[INDEX_W'(page)];
      end
    end
  end

  // every page is fresh, prefetched, on the free list or held, exactly once
  always_comb begin
    pages_placed = (32'(seq_ptr) <= PAGE_COUNT) && (32'(list_length) <= PAGE_COUNT)
        && (32'(fifo_count) <= PREFETCH)
        && (PAGE_COUNT - 32'(seq_ptr) + 32'(list_length) + 32'(fifo_count) + 32'(held_count) == PAGE_COUNT);
    for (int unsigned page = 0; page < PAGE_COUNT; page++) begin
      int unsigned places;
      places = ((page >= 32'(seq_ptr)) ? 1 : 0) + (held[page] ? 1 : 0);
      for (int unsigned entry = 0; entry < PREFETCH; entry++) begin
        places += ((entry < 32'(fifo_count)) && (32'(fifo_page[entry]) == page)) ? 1 : 0;
      end
      for (int unsigned step = 0; step < PAGE_COUNT; step++) begin
        places += ((step < 32'(list_length)) && (32'(list_page[step]) == page)) ? 1 : 0;
      end
      pages_placed = pages_placed && (places == 1);
    end
  end

  always_comb begin
    pages_in_range = 1'b1;
    for (int unsigned entry = 0; entry < PREFETCH; entry++) begin
      pages_in_range = pages_in_range && ((entry >= 32'(fifo_count)) || (32'(fifo_page[entry]) < PAGE_COUNT));
    end
    for (int unsigned step = 0; step < PAGE_COUNT; step++) begin
      pages_in_range = pages_in_range && ((step >= 32'(list_length)) || (32'(list_page[step]) < PAGE_COUNT));
    end
  end

  always_comb begin
    list_tail_ok = (list_length == '0);
    for (int unsigned step = 0; step < PAGE_COUNT; step++) begin
      if (32'(list_length) == step + 1) begin
        list_tail_ok = (list_page[step] == u_dut.tail_q);
      end
    end
  end

  assign fifo_pointers_ok = (32'(u_dut.u_prefetch.rd_ptr_q) < PREFETCH) && (32'(u_dut.u_prefetch.wr_ptr_q) < PREFETCH)
      && ((32'(u_dut.u_prefetch.rd_ptr_q) + 32'(fifo_count)) % PREFETCH == 32'(u_dut.u_prefetch.wr_ptr_q));

  // each open chain runs from its head through every member to its tail
  always_comb begin
    chains_ok = ((member_q[0] & member_q[1]) == '0) && ((has_next_q & ~held) == '0)
        && (taken_q == held_count);
    for (int unsigned chain = 0; chain < CHAINS; chain++) begin
      chains_ok = chains_ok && (open_q[chain] == (member_q[chain] != '0))
          && (!open_q[chain] || ((32'(length_q[chain]) == 32'($countones(member_q[chain])))
                                 && (32'(tail_q[chain]) < PAGE_COUNT)
                                 && !has_next_q[INDEX_W'(tail_q[chain])]));
      for (int unsigned step = 0; step < PAGE_COUNT; step++) begin
        if (open_q[chain] && (step < 32'(length_q[chain]))) begin
          chains_ok = chains_ok && (32'(chain_page[chain][step]) < PAGE_COUNT)
              && member_q[chain][INDEX_W'(chain_page[chain][step])];
          if (step + 1 == 32'(length_q[chain])) begin
            chains_ok = chains_ok && (chain_page[chain][step] == tail_q[chain]);
          end else begin
            chains_ok = chains_ok && has_next_q[INDEX_W'(chain_page[chain][step])];
          end
          for (int unsigned other = 0; other < step; other++) begin
            chains_ok = chains_ok && (chain_page[chain][other] != chain_page[chain][step]);
          end
        end
      end
    end
  end

  // the allocator keeps the link of every held page that has a successor
  always_comb begin
    links_ok = 1'b1;
    for (int unsigned page = 0; page < PAGE_COUNT; page++) begin
      if (has_next_q[page]) begin
        links_ok = links_ok && !u_dut.lvt_q[page] && (link_word[page] == next_q[page]);
      end
    end
  end

  `GDR_PROVE(i_pages_placed, pages_placed)
  `GDR_PROVE(i_pages_in_range, pages_in_range)
  `GDR_PROVE(i_list_tail, list_tail_ok)
  `GDR_PROVE(i_fifo_pointers, fifo_pointers_ok)
  `GDR_PROVE(i_chains, chains_ok)
  `GDR_PROVE(i_links, links_ok)
  `GDR_PROVE(i_lookup, u_dut.rd_next_q == granted_q)
  `GDR_PROVE(i_starved, (starved_q == '0) || ((starved_q == 3'd1) && pop_valid))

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
