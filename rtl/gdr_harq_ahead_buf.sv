`include "gdr_assert.svh"

module gdr_harq_ahead_buf
  import gdr_pkg::*;
#(
    parameter  int unsigned PAGES   = 24,
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned BUF_W   = $clog2(PAGES),
    localparam int unsigned ENT_W   = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // page read issued for a slot of the staged entry
    input  logic                 issue_i,
    input  logic [    ENT_W-1:0] issue_ent_i,
    input  logic [CB_PAGE_W-1:0] issue_slot_i,
    output logic [    BUF_W-1:0] free_page_o,
    output logic [      BUF_W:0] free_count_o,

    // entry freed with the pages it still holds
    input logic             release_valid_i,
    input logic [ENT_W-1:0] release_ent_i,

    // words returned by the back end
    input  logic              ret_valid_i,
    input  logic [ BUF_W-1:0] ret_buf_i,
    input  logic [DATA_W-1:0] ret_data_i,
    input  logic              ret_error_i,
    output logic [ ENT_W-1:0] ret_owner_o,
    output logic              ret_page_end_o,

    // stream of a bound entry
    input  logic                    take_i,
    input  logic [       ENT_W-1:0] take_ent_i,
    input  logic [MAX_CB_PAGES-1:0] take_written_i,
    output logic                    stream_o,
    output logic [       ENT_W-1:0] stream_ent_o,
    output logic                    stream_end_o,
    output logic                    page_sent_o,
    output logic                    data_valid_o,
    input  logic                    data_ready_i,
    output logic [      DATA_W-1:0] data_o,
    output logic                    data_error_o,
    output logic                    data_last_o,

    output logic [PAGES-1:0] held_o [ENTRIES],
    output logic [  BUF_W:0] pages_o
);

  localparam int unsigned WORDS = PAGES * HARQ_PAGE_WORDS;
  localparam int unsigned WORD_AW = $clog2(WORDS);
  localparam int unsigned STORE_W = HARQ_WORD_LLRS * LLR_W;

  // buffer pages
  logic [PAGES-1:0] free_map_q;
  logic [PAGES-1:0] landed_q;
  logic [PAGES-1:0] page_error_q;
  logic [ENT_W-1:0] owner_q[PAGES];
  logic [5:0] ret_word_q;

  // pages of each entry
  logic [PAGES-1:0] held_q[ENTRIES];
  logic [MAX_CB_PAGES-1:0][BUF_W-1:0] buf_q[ENTRIES];
  logic [MAX_CB_PAGES-1:0] slot_issued_q[ENTRIES];

  // stream
  logic stream_q;
  logic [ENT_W-1:0] stream_ent_q;
  logic [MAX_CB_PAGES-1:0] stream_left_q;
  logic [5:0] stream_word_q;
  logic out_valid_q;
  logic out_error_q;
  logic out_last_q;
  logic [CB_PAGE_W-1:0] stream_slot;
  logic [BUF_W-1:0] stream_page;
  logic stream_rd;
  logic stream_page_end;

  logic ram_rd_en;
  logic [WORD_AW-1:0] ram_rd_addr;
  logic [STORE_W-1:0] ram_rd_data;

  // lowest free page
  always_comb begin
    free_page_o  = '0;
    free_count_o = '0;
    for (int page = PAGES - 1; page >= 0; page--) begin
      if (free_map_q[page]) begin
        free_page_o = BUF_W'(page);
      end
      free_count_o = free_count_o + (BUF_W + 1)'(free_map_q[page]);
    end
  end

  assign ret_owner_o = owner_q[ret_buf_i];
  assign ret_page_end_o = ret_valid_i && (ret_word_q == 6'd63);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_map_q <= '1;
      landed_q <= '0;
      page_error_q <= '0;
      ret_word_q <= '0;
    end else begin
      free_map_q <= (free_map_q & ~(issue_i ? (PAGES'(1) << free_page_o) : '0))
                  | (page_sent_o ? (PAGES'(1) << stream_page) : '0)
                  | (release_valid_i ? held_q[release_ent_i] : '0);
      if (issue_i) begin
        landed_q[free_page_o] <= 1'b0;
        page_error_q[free_page_o] <= 1'b0;
      end
      if (ret_page_end_o) begin
        landed_q[ret_buf_i] <= 1'b1;
      end
      if (ret_valid_i && ret_error_i) begin
        page_error_q[ret_buf_i] <= 1'b1;
      end
      if (ret_valid_i) begin
        ret_word_q <= ret_word_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      owner_q[free_page_o] <= issue_ent_i;
    end
  end

  // pages come back to the free map page by page when sent, the rest at release
  for (genvar ent = 0; ent < ENTRIES; ent++) begin : g_ent
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q[ent] <= '0;
      end else begin
        held_q[ent] <= (held_q[ent]
                        | ((issue_i && (issue_ent_i == ENT_W'(ent))) ? (PAGES'(1) << free_page_o) : '0))
                     & ~((page_sent_o && (stream_ent_q == ENT_W'(ent))) ? (PAGES'(1) << stream_page) : '0)
                     & ~((release_valid_i && (release_ent_i == ENT_W'(ent))) ? '1 : '0);
      end
    end

    always_ff @(posedge clk_i) begin
      if (issue_i && (issue_ent_i == ENT_W'(ent))) begin
        buf_q[ent][issue_slot_i] <= free_page_o;
      end
    end

    // a bound entry may be streamed while it still issues, so a slot is read only once issued
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_issued_q[ent] <= '0;
      end else if (release_valid_i && (release_ent_i == ENT_W'(ent))) begin
        slot_issued_q[ent] <= '0;
      end else if (issue_i && (issue_ent_i == ENT_W'(ent))) begin
        slot_issued_q[ent][issue_slot_i] <= 1'b1;
      end
    end

    assign held_o[ent] = held_q[ent];
  end

  // stream of the bound entry, page by page once each page has landed
  always_comb begin
    stream_slot = '0;
    for (int slot = MAX_CB_PAGES - 1; slot >= 0; slot--) begin
      if (stream_left_q[slot]) begin
        stream_slot = CB_PAGE_W'(slot);
      end
    end
  end

  assign stream_page = buf_q[stream_ent_q][stream_slot];
  assign stream_rd = stream_q && slot_issued_q[stream_ent_q][stream_slot] && landed_q[stream_page]
                  && (!out_valid_q || data_ready_i);
  assign stream_page_end = (stream_word_q == 6'd63);
  assign page_sent_o = stream_rd && stream_page_end;
  assign stream_end_o = page_sent_o && ((stream_left_q & ~(MAX_CB_PAGES'(1) << stream_slot)) == '0);
  assign stream_o = stream_q;
  assign stream_ent_o = stream_ent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q <= 1'b0;
      stream_ent_q <= '0;
      stream_left_q <= '0;
      stream_word_q <= '0;
      out_valid_q <= 1'b0;
      out_error_q <= 1'b0;
      out_last_q <= 1'b0;
    end else begin
      if (take_i) begin
        stream_q <= 1'b1;
        stream_ent_q <= take_ent_i;
        stream_left_q <= take_written_i;
        stream_word_q <= '0;
      end else if (stream_rd) begin
        stream_word_q <= stream_word_q + 1'b1;
        if (stream_page_end) begin
          stream_left_q[stream_slot] <= 1'b0;
        end
        if (stream_end_o) begin
          stream_q <= 1'b0;
        end
      end
      if (stream_rd) begin
        out_valid_q <= 1'b1;
        out_error_q <= page_error_q[stream_page];
        out_last_q  <= stream_end_o;
      end else if (data_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign ram_rd_en   = stream_rd;
  assign ram_rd_addr = {stream_page, stream_word_q};

  // prefetch buffer
  gdr_ram_1r1w #(
      .WIDTH(STORE_W),
      .DEPTH(WORDS)
  ) u_buffer (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ret_valid_i),
      .wr_addr_i({ret_buf_i, ret_word_q}),
      // a failed read stores no soft bits
      .wr_data_i(ret_error_i ? '0 : ret_data_i[STORE_W-1:0])
  );

  assign data_valid_o = out_valid_q;
  assign data_o = {{(DATA_W - STORE_W) {1'b0}}, ram_rd_data};
  assign data_error_o = out_error_q;
  assign data_last_o = out_last_q;
  assign pages_o = (BUF_W + 1)'(PAGES) - free_count_o;

  logic held_overlap;
  logic [BUF_W:0] held_count;

  always_comb begin
    held_overlap = 1'b0;
    held_count   = '0;
    for (int page = 0; page < PAGES; page++) begin
      logic seen;
      seen = free_map_q[page];
      for (int ent = 0; ent < ENTRIES; ent++) begin
        if (held_q[ent][page]) begin
          held_overlap = held_overlap || seen;
          seen = 1'b1;
        end
      end
      held_count = held_count + (BUF_W + 1)'(seen);
    end
  end

  logic unused;
  assign unused = ^ret_data_i[DATA_W-1:STORE_W];

  // every buffer page is free or held by exactly one entry
  `GDR_ASSERT(page_one_owner, !held_overlap)
  `GDR_ASSERT(page_accounted, held_count == (BUF_W + 1)'(PAGES))
  `GDR_ASSERT(issue_has_page, issue_i |-> free_map_q[free_page_o])
  `GDR_ASSERT(return_to_held_page, ret_valid_i |-> held_q[ret_owner_o][ret_buf_i])
  `GDR_ASSERT(stream_landed_only, stream_rd |-> landed_q[stream_page])
  `GDR_ASSERT(issue_once, issue_i |-> !slot_issued_q[issue_ent_i][issue_slot_i])
  `GDR_ASSERT(take_when_idle, take_i |-> !stream_q)
  `GDR_ASSERT_HOLD(data_hold, data_valid_o, data_ready_i, {data_o, data_error_o, data_last_o})
  `GDR_ASSERT_KNOWN(data_valid_known, data_valid_o)

endmodule
