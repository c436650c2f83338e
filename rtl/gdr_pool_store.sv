`include "gdr_assert.svh"

module gdr_pool_store
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = POOL_PAGES
) (
    input logic clk_i,
    // sampled by disable iff in the hold assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Packed beats of the decision cycle. A spill beat is the beat after the stored one, so it
    // lies in the other bank.
    input logic                     store_valid_i,
    input logic [  POOL_PAGE_W-1:0] store_page_i,
    input logic [PAGE_OFFSET_W-1:0] store_offset_i,
    input logic [       BEAT_W-1:0] store_data_i,
    input logic                     spill_valid_i,
    input logic [  POOL_PAGE_W-1:0] spill_page_i,
    input logic [       BEAT_W-1:0] spill_data_i,

    // chain read, started on a request and set up from the chain record a cycle later, and
    // finished in the cycle after the front end takes its last beat
    input  logic                       rd_req_valid_i,
    output logic                       rd_req_ready_o,
    input  gdr_jid_t                   rd_req_jid_i,
    input  logic                       rd_hold_i,
    input  logic     [POOL_PAGE_W-1:0] chain_head_i,
    input  logic     [ JOB_BEAT_W-1:0] chain_beats_i,
    output logic                       rd_finish_o,
    output gdr_jid_t                   rd_jid_o,

    // next-page lookup in the allocator
    output logic                   next_req_valid_o,
    input  logic                   next_req_ready_i,
    output logic [POOL_PAGE_W-1:0] next_req_page_o,
    input  logic                   next_rsp_valid_i,
    input  logic [POOL_PAGE_W-1:0] next_rsp_page_i,

    // pages whose last beat has been read
    output logic        splice_valid_o,
    input  logic        splice_take_i,
    output gdr_splice_t splice_o,

    // beats toward the front end
    output logic              rd_valid_o,
    input  logic              rd_ready_i,
    output logic [BEAT_W-1:0] rd_data_o,
    output logic              rd_last_o
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = PAGE_COUNT * POOL_PAGE_BEATS / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_OFFSET_W = PAGE_OFFSET_W - 1;
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SPLICE_W = $bits(gdr_splice_t);
  localparam int unsigned OUT_W = JID_W + 1 + BEAT_W;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_LOOKUP,
    RD_RUN
  } rd_state_e;

  // write stage, one write per bank
  logic        [BANK_OFFSET_W-1:0] spill_row;
  logic        [        BANKS-1:0] wr_en_q;
  logic        [  BANK_ADDR_W-1:0] wr_addr_q       [BANKS];
  logic        [       BEAT_W-1:0] wr_data_q       [BANKS];
  logic        [       BEAT_W-1:0] bank_rd_data    [BANKS];
  logic                            ret_bank_q;

  // read sequencer
  rd_state_e                       rd_state_q;
  gdr_jid_t                        rd_jid_q;
  logic        [  POOL_PAGE_W-1:0] rd_page_q;
  logic        [PAGE_OFFSET_W-1:0] rd_off_q;
  logic        [   JOB_BEAT_W-1:0] rd_left_q;
  logic        [  POOL_PAGE_W-1:0] rd_next_q;
  logic                            rd_next_valid_q;
  logic                            rd_next_pend_q;
  logic                            rd_start;
  logic                            rd_issue;
  logic                            rd_page_end;
  logic                            rd_more_pages;
  logic                            rd_credit;
  logic                            rd_issue_last;
  logic                            ret_valid_q;
  logic                            ret_last_q;
  gdr_jid_t                        ret_jid_q;
  logic        [       BEAT_W-1:0] data_rd_data;
  gdr_jid_t                        out_jid;
  logic                            out_take_last;
  logic                            rd_finish_q;
  gdr_jid_t                        rd_finish_jid_q;
  logic        [    OUT_CNT_W-1:0] out_count;
  logic                            out_push_ready;

  // page returns
  logic                            splice_push;
  logic                            splice_ready;
  gdr_splice_t                     splice_in;
  logic        [              1:0] splice_count;

  // The write lands one cycle after the beat decision, which takes the decision off the
  // RAM enables. No read can reach the page earlier, because a chain is read only after
  // its completion has been reported.
  assign spill_row = BANK_OFFSET_W'((store_offset_i + 1'b1) >> 1);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic store_here;
    logic spill_here;

    assign store_here = store_offset_i[0] == 1'(bank);
    assign spill_here = !store_here;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_en_q[bank] <= 1'b0;
      end else begin
        wr_en_q[bank] <= (store_valid_i && store_here) || (spill_valid_i && spill_here);
      end
    end

    always_ff @(posedge clk_i) begin
      if (store_here) begin
        wr_addr_q[bank] <= BANK_ADDR_W'({store_page_i, store_offset_i[PAGE_OFFSET_W-1:1]});
        wr_data_q[bank] <= store_data_i;
      end else begin
        wr_addr_q[bank] <= BANK_ADDR_W'({spill_page_i, spill_row});
        wr_data_q[bank] <= spill_data_i;
      end
    end

    gdr_ram_1r1w #(
        .WIDTH(BEAT_W),
        .DEPTH(BANK_DEPTH)
    ) u_data_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_issue && (rd_off_q[0] == 1'(bank))),
        .rd_addr_i(BANK_ADDR_W'({rd_page_q, rd_off_q[PAGE_OFFSET_W-1:1]})),
        .rd_data_o(bank_rd_data[bank]),
        .wr_en_i  (wr_en_q[bank]),
        .wr_addr_i(wr_addr_q[bank]),
        .wr_data_i(wr_data_q[bank])
    );

    `GDR_ASSERT(
        write_not_read,
        (wr_en_q[bank] && rd_issue) |-> (wr_addr_q[bank][BANK_ADDR_W-1:BANK_OFFSET_W] != rd_page_q))
  end

  assign data_rd_data = bank_rd_data[ret_bank_q];

  // read sequencer
  assign rd_req_ready_o = (rd_state_q == RD_IDLE) && !rd_hold_i;
  assign rd_start = rd_req_valid_i && rd_req_ready_o;
  assign rd_more_pages = 32'(rd_left_q) > (POOL_PAGE_BEATS - 32'(rd_off_q));
  assign rd_page_end = (&rd_off_q) || (rd_left_q == JOB_BEAT_W'(1));
  assign rd_credit = (32'(out_count) + 32'(ret_valid_q)) < OUT_DEPTH;
  assign rd_issue = (rd_state_q == RD_RUN) && (rd_left_q != '0) && rd_credit
                    && (!rd_page_end || ((!rd_more_pages || rd_next_valid_q) && splice_ready));
  assign rd_issue_last = rd_issue && (rd_left_q == JOB_BEAT_W'(1));
  assign next_req_valid_o = (rd_state_q == RD_RUN) && rd_more_pages && !rd_next_valid_q
                            && !rd_next_pend_q;
  assign next_req_page_o = rd_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_IDLE;
      rd_jid_q <= '0;
      rd_page_q <= '0;
      rd_off_q <= '0;
      rd_left_q <= '0;
      rd_next_q <= '0;
      rd_next_valid_q <= 1'b0;
      rd_next_pend_q <= 1'b0;
      ret_valid_q <= 1'b0;
      ret_last_q <= 1'b0;
      ret_jid_q <= '0;
      ret_bank_q <= 1'b0;
    end else begin
      ret_valid_q <= rd_issue;
      ret_last_q  <= rd_issue_last;
      if (rd_issue) begin
        ret_jid_q  <= rd_jid_q;
        ret_bank_q <= rd_off_q[0];
      end
      unique case (rd_state_q)
        RD_IDLE: begin
          if (rd_start) begin
            rd_state_q <= RD_LOOKUP;
            rd_jid_q   <= rd_req_jid_i;
          end
        end
        RD_LOOKUP: begin
          rd_state_q <= RD_RUN;
          rd_page_q <= chain_head_i;
          rd_off_q <= '0;
          rd_left_q <= chain_beats_i;
          rd_next_valid_q <= 1'b0;
          rd_next_pend_q <= 1'b0;
        end
        RD_RUN: begin
          if (next_req_valid_o && next_req_ready_i) begin
            rd_next_pend_q <= 1'b1;
          end
          if (next_rsp_valid_i) begin
            rd_next_q <= next_rsp_page_i;
            rd_next_valid_q <= 1'b1;
            rd_next_pend_q <= 1'b0;
          end
          if (rd_issue) begin
            rd_left_q <= rd_left_q - 1'b1;
            if (rd_page_end) begin
              rd_page_q <= rd_next_q;
              rd_off_q <= '0;
              rd_next_valid_q <= 1'b0;
            end else begin
              rd_off_q <= rd_off_q + 1'b1;
            end
          end
          if (rd_issue_last || (rd_left_q == '0)) begin
            rd_state_q <= RD_IDLE;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  // the chain stays in the read state until its last beat has left the output buffer
  assign out_take_last = rd_valid_o && rd_ready_i && rd_last_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_finish_q <= 1'b0;
      rd_finish_jid_q <= '0;
    end else begin
      rd_finish_q <= out_take_last;
      if (out_take_last) begin
        rd_finish_jid_q <= out_jid;
      end
    end
  end

  assign rd_finish_o = rd_finish_q;
  assign rd_jid_o = rd_finish_jid_q;

  // a page goes back once its last beat is read
  assign splice_push = rd_issue && rd_page_end;
  assign splice_in.head = rd_page_q;
  assign splice_in.tail = rd_page_q;
  assign splice_in.pages = CHAIN_PAGES_W'(1);
  assign splice_in.queue_id = rd_jid_q.queue;

  gdr_fifo #(
      .WIDTH(SPLICE_W),
      .DEPTH(2)
  ) u_splice_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(splice_push),
      .push_ready_o(splice_ready),
      .push_data_i (splice_in),
      .pop_valid_o (splice_valid_o),
      .pop_ready_i (splice_take_i),
      .pop_data_o  (splice_o),
      .count_o     (splice_count)
  );

  gdr_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ret_valid_q),
      .push_ready_o(out_push_ready),
      .push_data_i ({ret_jid_q, ret_last_q, data_rd_data}),
      .pop_valid_o (rd_valid_o),
      .pop_ready_i (rd_ready_i),
      .pop_data_o  ({out_jid, rd_last_o, rd_data_o}),
      .count_o     (out_count)
  );

  logic unused_count;
  assign unused_count = ^splice_count;

  `GDR_ASSERT(out_never_overflows, ret_valid_q |-> out_push_ready)
  `GDR_ASSERT(read_not_empty, (rd_state_q == RD_LOOKUP) |-> (chain_beats_i != '0))
  `GDR_ASSERT(next_rsp_expected, next_rsp_valid_i |-> rd_next_pend_q)
  `GDR_ASSERT(splice_take_valid, splice_take_i |-> splice_valid_o)
  `GDR_ASSERT_HOLD(rd_hold, rd_valid_o, rd_ready_i, {rd_last_o, rd_data_o})
  `GDR_ASSERT_KNOWN(rd_valid_known, rd_valid_o)
  `GDR_ASSERT(spill_follows_store, spill_valid_i |-> store_valid_i)
  `GDR_ASSERT_KNOWN(wr_en_known, wr_en_q)

endmodule
