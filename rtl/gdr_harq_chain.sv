`include "gdr_assert.svh"

module gdr_harq_chain
  import gdr_pkg::*;
#(
    parameter  int unsigned PAGE_COUNT = 1024,
    parameter  int unsigned NUM_CTX    = 16,
    localparam int unsigned CTX_W      = $clog2(NUM_CTX),
    localparam int unsigned COUNT_W    = HARQ_PAGE_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // commands of the process engine, taken in the cycle they are asserted, one at a time
    input logic                   walk_i,
    input logic                   walk_from_ram_i,
    input logic [HARQ_PAGE_W-1:0] walk_start_i,
    input logic [         CB_W:0] walk_skip_i,
    input logic [  CB_PAGE_W-1:0] cb_pages_i,

    input logic                                     flags_i,
    input logic                                     flags_set_i,
    input logic [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] flags_pages_i,
    input logic [   CB_PAGE_W-1:0]                  flags_count_i,
    input logic [MAX_CB_PAGES-1:0]                  flags_mask_i,

    input logic                   append_i,
    input logic                   append_link_i,
    input logic [HARQ_PAGE_W-1:0] append_tail_i,

    output logic                   pop_o,
    input  logic                   pop_valid_i,
    input  logic [HARQ_PAGE_W-1:0] pop_page_i,

    // pages of the walked code block or the appended pages, in slot order
    output logic                    page_valid_o,
    output logic [   CB_PAGE_W-1:0] page_slot_o,
    output logic [ HARQ_PAGE_W-1:0] page_o,
    output logic                    done_o,
    output logic [MAX_CB_PAGES-1:0] mask_o,
    output logic [ HARQ_PAGE_W-1:0] first_page_o,
    output logic [ HARQ_PAGE_W-1:0] last_page_o,

    // chain detached from its process, with the jobs in flight on it
    input logic                   detach_i,
    input logic [    QUEUE_W-1:0] detach_queue_i,
    input logic [HARQ_PAGE_W-1:0] detach_head_i,
    input logic [HARQ_PAGE_W-1:0] detach_tail_i,
    input logic [    COUNT_W-1:0] detach_count_i,
    input logic [    NUM_CTX-1:0] detach_mask_i,

    // job done, no longer holds any parked chain
    input logic             release_valid_i,
    input logic [CTX_W-1:0] release_ctx_i,

    // whole chain to the free list
    output logic                   join_valid_o,
    output logic [    QUEUE_W-1:0] join_queue_o,
    output logic [HARQ_PAGE_W-1:0] join_head_o,
    output logic [HARQ_PAGE_W-1:0] join_tail_o,
    output logic [    COUNT_W-1:0] join_count_o,

    // free-list links of the allocator
    input  logic                   link_rd_en_i,
    input  logic [HARQ_PAGE_W-1:0] link_rd_page_i,
    output logic [HARQ_PAGE_W-1:0] link_rd_next_o,
    input  logic                   link_wr_en_i,
    input  logic [HARQ_PAGE_W-1:0] link_wr_page_i,
    input  logic [HARQ_PAGE_W-1:0] link_wr_next_i,

    output logic [COUNT_W-1:0] pending_pages_o
);

  // a parked chain has a job in flight that no other slot holds
  localparam int unsigned SLOTS = NUM_CTX;
  localparam int unsigned PARK_W = $clog2(SLOTS);
  localparam int unsigned PAGE_AW = $clog2(PAGE_COUNT);

  typedef struct packed {
    logic                   written;
    logic [HARQ_PAGE_W-1:0] next;
  } link_t;

  typedef enum logic [2:0] {
    CH_IDLE,
    CH_WALK,
    CH_DRAIN,
    CH_FLAGS,
    CH_ALLOC_TAIL,
    CH_ALLOC,
    CH_ALLOC_END
  } state_e;

  // command in progress
  state_e state_q;
  logic [HARQ_PAGE_W-1:0] ptr_q;
  logic from_ram_q;
  logic [CB_W:0] skip_q;
  logic [CB_PAGE_W-1:0] in_block_q;
  logic [CB_PAGE_W-1:0] slot_q;
  logic collect_q;
  logic [MAX_CB_PAGES-1:0] mask_q;
  logic [MAX_CB_PAGES-1:0] mask_d;
  logic [CB_PAGE_W-1:0] cb_pages_q;
  logic set_q;
  logic link_q;
  logic tail_written_q;
  logic [HARQ_PAGE_W-1:0] tail_q;
  logic [HARQ_PAGE_W-1:0] first_q;
  logic [HARQ_PAGE_W-1:0] walk_page;

  // parked chains
  logic [SLOTS-1:0] slot_valid_q, slot_valid_d;
  logic [QUEUE_W-1:0] slot_queue_q[SLOTS], slot_queue_d[SLOTS];
  logic [HARQ_PAGE_W-1:0] slot_head_q[SLOTS], slot_head_d[SLOTS];
  logic [HARQ_PAGE_W-1:0] slot_tail_q[SLOTS], slot_tail_d[SLOTS];
  logic [COUNT_W-1:0] slot_count_q[SLOTS], slot_count_d[SLOTS];
  logic [NUM_CTX-1:0] slot_mask_q[SLOTS], slot_mask_d[SLOTS];
  logic [COUNT_W-1:0] pending_pages_q, pending_pages_d;

  logic [SLOTS-1:0] done_q;
  logic done_valid;
  logic open_valid;
  logic [PARK_W-1:0] open_slot;
  logic join_now;
  logic park;

  // chain detached with no job in flight, joined in the next cycle
  logic now_q;
  logic [QUEUE_W-1:0] now_queue_q;
  logic [HARQ_PAGE_W-1:0] now_head_q;
  logic [HARQ_PAGE_W-1:0] now_tail_q;
  logic [COUNT_W-1:0] now_count_q;

  logic rd_en;
  logic [HARQ_PAGE_W-1:0] rd_addr;
  logic wr_en;
  logic [HARQ_PAGE_W-1:0] wr_addr;
  link_t wr_data;
  logic ram_rd_en;
  logic [HARQ_PAGE_W-1:0] ram_rd_addr;
  link_t ram_rd_data;
  logic ram_wr_en;
  logic [HARQ_PAGE_W-1:0] ram_wr_addr;
  link_t ram_wr_data;

  // next page and written flag of every page, free-list links included
  gdr_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(PAGE_COUNT)
  ) u_next_table (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr[PAGE_AW-1:0]),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(ram_wr_addr[PAGE_AW-1:0]),
      .wr_data_i(ram_wr_data)
  );

  assign walk_page = from_ram_q ? ram_rd_data.next : ptr_q;

  // commands
  always_comb begin
    rd_en = 1'b0;
    rd_addr = walk_page;
    wr_en = 1'b0;
    wr_addr = ptr_q;
    wr_data = '{written: 1'b0, next: pop_page_i};
    pop_o = 1'b0;
    page_valid_o = 1'b0;
    page_slot_o = slot_q;
    page_o = walk_page;
    done_o = 1'b0;
    mask_d = mask_q;

    unique case (state_q)
      CH_IDLE: begin
        // the first read of a walk from the cursor and of the tail of an append
        if (walk_i && walk_from_ram_i) begin
          rd_en   = 1'b1;
          rd_addr = walk_start_i;
        end
        if (append_i) begin
          rd_en   = append_link_i;
          rd_addr = append_tail_i;
        end
      end

      // skip to the code block, then collect its pages
      CH_WALK: begin
        rd_en = 1'b1;
        if (collect_q) begin
          mask_d[slot_q-1'b1] = ram_rd_data.written;
        end
        page_valid_o = (skip_q == '0);
      end

      CH_DRAIN: begin
        mask_d[slot_q-1'b1] = ram_rd_data.written;
        done_o = 1'b1;
      end

      // read or set the written flags of a job's pages, one page per cycle
      CH_FLAGS: begin
        rd_en   = (slot_q < flags_count_i) && (!set_q || flags_mask_i[slot_q]);
        rd_addr = flags_pages_i[slot_q];
        if (slot_q != '0) begin
          if (!set_q) begin
            mask_d[slot_q-1'b1] = ram_rd_data.written;
          end else if (flags_mask_i[slot_q-1'b1]) begin
            wr_en   = 1'b1;
            wr_addr = flags_pages_i[slot_q-1'b1];
            wr_data = '{written: 1'b1, next: ram_rd_data.next};
          end
        end
        done_o = (slot_q == flags_count_i);
      end

      // The tail's flag is read before the first pop, because a pop reads the free-list link
      // of the page it takes.
      CH_ALLOC_TAIL: begin
        pop_o = 1'b1;
      end

      // link new pages behind the tail with their written flags clear
      CH_ALLOC: begin
        page_valid_o = 1'b1;
        page_o = pop_page_i;
        wr_en = (slot_q != '0) || link_q;
        if (slot_q == '0) begin
          wr_addr = tail_q;
          wr_data = '{written: tail_written_q, next: pop_page_i};
        end
        pop_o = (slot_q + 1'b1 < cb_pages_q);
      end

      CH_ALLOC_END: begin
        wr_en   = 1'b1;
        wr_data = '{written: 1'b0, next: ptr_q};
        done_o  = 1'b1;
      end

      default: begin
      end
    endcase
  end

  assign mask_o = mask_d;
  assign first_page_o = first_q;
  assign last_page_o = ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CH_IDLE;
      from_ram_q <= 1'b0;
      skip_q <= '0;
      in_block_q <= '0;
      slot_q <= '0;
      collect_q <= 1'b0;
      mask_q <= '0;
      cb_pages_q <= '0;
      set_q <= 1'b0;
      link_q <= 1'b0;
    end else begin
      mask_q <= mask_d;
      unique case (state_q)
        CH_IDLE: begin
          slot_q <= '0;
          mask_q <= '0;
          cb_pages_q <= cb_pages_i;
          if (walk_i) begin
            from_ram_q <= walk_from_ram_i;
            skip_q <= walk_skip_i;
            in_block_q <= '0;
            collect_q <= 1'b0;
            state_q <= CH_WALK;
          end else if (flags_i) begin
            set_q   <= flags_set_i;
            state_q <= CH_FLAGS;
          end else if (append_i) begin
            link_q  <= append_link_i;
            state_q <= CH_ALLOC_TAIL;
          end
        end
        CH_WALK: begin
          from_ram_q <= 1'b1;
          if (skip_q == '0) begin
            collect_q <= 1'b1;
            slot_q <= slot_q + 1'b1;
            if (slot_q == cb_pages_q - 1'b1) begin
              state_q <= CH_DRAIN;
            end
          end else begin
            collect_q <= 1'b0;
            if (in_block_q == cb_pages_q - 1'b1) begin
              in_block_q <= '0;
              skip_q <= skip_q - 1'b1;
            end else begin
              in_block_q <= in_block_q + 1'b1;
            end
          end
        end
        CH_DRAIN: begin
          state_q <= CH_IDLE;
        end
        CH_FLAGS: begin
          slot_q <= slot_q + 1'b1;
          if (done_o) begin
            state_q <= CH_IDLE;
          end
        end
        CH_ALLOC_TAIL: begin
          state_q <= CH_ALLOC;
        end
        CH_ALLOC: begin
          slot_q <= slot_q + 1'b1;
          if (!pop_o) begin
            state_q <= CH_ALLOC_END;
          end
        end
        CH_ALLOC_END: begin
          state_q <= CH_IDLE;
        end
        default: state_q <= CH_IDLE;
      endcase
    end
  end

  // working data, meaningful only in the states that load it
  always_ff @(posedge clk_i) begin
    if (state_q == CH_IDLE) begin
      ptr_q  <= walk_start_i;
      tail_q <= append_tail_i;
    end else if (state_q == CH_WALK) begin
      ptr_q <= walk_page;
    end else if (state_q == CH_ALLOC_TAIL) begin
      tail_written_q <= ram_rd_data.written;
    end else if (state_q == CH_ALLOC) begin
      ptr_q <= pop_page_i;
      if (slot_q == '0) begin
        first_q <= pop_page_i;
      end
    end
  end

  // The allocator reads and writes free-list links only in cycles in which no command uses
  // that port of the table (pops while allocating, joins in CH_IDLE).
  always_comb begin
    ram_rd_en   = rd_en || link_rd_en_i;
    ram_rd_addr = link_rd_en_i ? link_rd_page_i : rd_addr;
    ram_wr_en   = wr_en || link_wr_en_i;
    ram_wr_addr = link_wr_en_i ? link_wr_page_i : wr_addr;
    ram_wr_data = link_wr_en_i ? '{written: 1'b0, next: link_wr_next_i} : wr_data;
  end

  assign link_rd_next_o = ram_rd_data.next;

  // lowest open slot
  always_comb begin
    open_valid = 1'b0;
    open_slot  = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        open_valid = 1'b1;
        open_slot  = PARK_W'(slot);
      end
    end
  end

  // A chain with no job in flight is joined in the cycle after its detach, any other in the
  // cycle after the completion of its last job. Both are registered to keep the quota counts
  // off the job match and the slot search.
  assign join_now = detach_i && (detach_mask_i == '0);
  assign park = detach_i && (detach_mask_i != '0);
  assign done_valid = (done_q != '0);

  always_comb begin
    join_valid_o = now_q || done_valid;
    join_queue_o = now_queue_q;
    join_head_o  = now_head_q;
    join_tail_o  = now_tail_q;
    join_count_o = now_count_q;
    if (!now_q) begin
      join_queue_o = '0;
      join_head_o  = '0;
      join_tail_o  = '0;
      join_count_o = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (done_q[slot]) begin
          join_queue_o = join_queue_o | slot_queue_q[slot];
          join_head_o  = join_head_o | slot_head_q[slot];
          join_tail_o  = join_tail_o | slot_tail_q[slot];
          join_count_o = join_count_o | slot_count_q[slot];
        end
      end
    end
  end

  assign pending_pages_o = pending_pages_q;

  always_comb begin
    slot_valid_d = slot_valid_q;
    slot_queue_d = slot_queue_q;
    slot_head_d = slot_head_q;
    slot_tail_d = slot_tail_q;
    slot_count_d = slot_count_q;
    slot_mask_d = slot_mask_q;
    pending_pages_d = pending_pages_q + (detach_i ? detach_count_i : '0)
                    - (join_valid_o ? join_count_o : '0);
    slot_valid_d = slot_valid_q & ~done_q;

    if (release_valid_i) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_mask_d[slot][release_ctx_i] = 1'b0;
      end
    end

    // park the chain until the jobs that use it are done
    if (park) begin
      slot_valid_d[open_slot] = 1'b1;
      slot_queue_d[open_slot] = detach_queue_i;
      slot_head_d[open_slot]  = detach_head_i;
      slot_tail_d[open_slot]  = detach_tail_i;
      slot_count_d[open_slot] = detach_count_i;
      slot_mask_d[open_slot]  = detach_mask_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      done_q <= '0;
      pending_pages_q <= '0;
      now_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_valid_d;
      pending_pages_q <= pending_pages_d;
      now_q <= join_now;
      for (int slot = 0; slot < SLOTS; slot++) begin
        done_q[slot] <= slot_valid_d[slot] && (slot_mask_d[slot] == '0);
      end
    end
  end

  // working data, meaningful only while its slot is valid
  always_ff @(posedge clk_i) begin
    slot_queue_q <= slot_queue_d;
    slot_head_q  <= slot_head_d;
    slot_tail_q  <= slot_tail_d;
    slot_count_q <= slot_count_d;
    slot_mask_q  <= slot_mask_d;
    if (detach_i) begin
      now_queue_q <= detach_queue_i;
      now_head_q  <= detach_head_i;
      now_tail_q  <= detach_tail_i;
      now_count_q <= detach_count_i;
    end
  end

`ifndef SYNTHESIS
  // Pages held by chains, followed through a copy of the table. A joined chain must be exactly
  // its page count of held pages, none twice, ending at its tail.
  logic [PAGE_COUNT-1:0] page_held_q;
  logic [HARQ_PAGE_W-1:0] shadow_next_q[PAGE_COUNT];
  logic [PAGE_COUNT-1:0] join_pages;
  logic join_chain_ok;

  always_comb begin
    logic [HARQ_PAGE_W-1:0] page;
    join_pages = '0;
    join_chain_ok = 1'b1;
    page = join_head_o;
    if (join_valid_o) begin
      for (int step = 0; step < PAGE_COUNT; step++) begin
        if (COUNT_W'(step) < join_count_o) begin
          if (!page_held_q[page[PAGE_AW-1:0]] || join_pages[page[PAGE_AW-1:0]]) begin
            join_chain_ok = 1'b0;
          end
          if ((COUNT_W'(step + 1) == join_count_o) && (page != join_tail_o)) begin
            join_chain_ok = 1'b0;
          end
          join_pages[page[PAGE_AW-1:0]] = 1'b1;
          page = shadow_next_q[page[PAGE_AW-1:0]];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_held_q <= '0;
    end else begin
      page_held_q <= page_held_q & ~join_pages;
      if (pop_valid_i) begin
        page_held_q[pop_page_i[PAGE_AW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_wr_en) begin
      shadow_next_q[ram_wr_addr[PAGE_AW-1:0]] <= ram_wr_data.next;
    end
  end

  `GDR_ASSERT(pop_of_free_page, pop_valid_i |-> !page_held_q[pop_page_i[PAGE_AW-1:0]])
  `GDR_ASSERT(join_of_held_chain, join_valid_o |-> join_chain_ok)
`endif

  `GDR_ASSERT(slot_available, park |-> open_valid)
  `GDR_ASSERT(detach_not_empty, detach_i |-> (detach_count_i != '0))
  `GDR_ASSERT(one_join, !(now_q && done_valid))
  `GDR_ASSERT(one_done, $onehot0(done_q))
  `GDR_ASSERT(join_when_idle, join_valid_o |-> (state_q == CH_IDLE))
  `GDR_ASSERT(one_reader, !(rd_en && link_rd_en_i))
  `GDR_ASSERT(one_writer, !(wr_en && link_wr_en_i))
  `GDR_ASSERT(done_after_release, done_valid |-> $past(release_valid_i))
  `GDR_ASSERT(one_command, $countones({walk_i, flags_i, append_i}) <= 1)
  `GDR_ASSERT(command_when_idle, (walk_i || flags_i || append_i) |-> (state_q == CH_IDLE))
  `GDR_ASSERT(pop_in_alloc, pop_valid_i |-> (state_q == CH_ALLOC))
  `GDR_ASSERT(pages_in_range,
              (walk_i || append_i) |-> (cb_pages_i != '0 && 32'(cb_pages_i) <= MAX_CB_PAGES))
  `GDR_ASSERT(walk_collects_whole_block,
              (state_q == CH_WALK && skip_q == '0) |-> (slot_q < cb_pages_q))
  `GDR_ASSERT(next_rd_in_range, ram_rd_en |-> (32'(ram_rd_addr) < PAGE_COUNT))
  `GDR_ASSERT(next_wr_in_range, ram_wr_en |-> (32'(ram_wr_addr) < PAGE_COUNT))

endmodule
