`include "gdr_assert.svh"

module gdr_harq_sram
  import gdr_pkg::*;
#(
    parameter int unsigned PAGE_COUNT = 1024
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic          rd_req_valid_i,
    output logic          rd_req_ready_o,
    input  gdr_hm_req_t   rd_req_i,
    output logic          rd_data_valid_o,
    input  logic          rd_data_ready_i,
    output gdr_hm_rdata_t rd_data_o,

    input  logic          wr_valid_i,
    output logic          wr_ready_o,
    input  gdr_hm_wdata_t wr_i,
    output logic          wr_ack_valid_o,
    output logic          wr_ack_error_o
);

  localparam int unsigned BANKS = IN_HARQ_BANKS;
  localparam int unsigned BANK_SEL_W = $clog2(BANKS);
  localparam int unsigned WORDS = PAGE_COUNT * HARQ_PAGE_WORDS;
  localparam int unsigned BANK_DEPTH = WORDS / BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  logic open_q;
  logic rd_active_q;
  logic [HARQ_ADDR_W-1:0] rd_addr_q;
  logic [6:0] rd_left_q;
  logic rd_issued_q;
  logic rd_range_error_q;
  logic rd_last_q;
  logic [BANK_SEL_W-1:0] rd_bank_q;
  logic ack_q;
  logic ack_error_q;
  logic wr_error_q;

  logic wr_fire;
  logic wr_in_range;
  logic [BANK_SEL_W-1:0] wr_bank;
  logic [BANK_SEL_W-1:0] rd_bank;
  logic rd_in_range;
  logic rd_issue;
  logic [OUT_CNT_W-1:0] out_count;
  logic out_push_ready;
  gdr_hm_rdata_t out_in;
  logic [DATA_W-1:0] bank_rd_data[BANKS];

  // ports stay closed until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // writes take the bank first; a read behind them slips one cycle and then runs clear
  assign wr_ready_o = open_q;
  assign wr_fire = wr_valid_i && wr_ready_o;
  assign wr_bank = wr_i.addr[BANK_SEL_W-1:0];
  assign wr_in_range = (32'(wr_i.addr) < WORDS);
  assign rd_bank = rd_addr_q[BANK_SEL_W-1:0];
  assign rd_in_range = (32'(rd_addr_q) < WORDS);
  assign rd_issue = rd_active_q && (32'(out_count) + 32'(rd_issued_q) < OUT_DEPTH)
                 && !(wr_fire && wr_in_range && (wr_bank == rd_bank));
  assign rd_req_ready_o = open_q && (!rd_active_q || (rd_issue && rd_left_q == 7'd1));

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic wr_here;
    logic rd_here;

    assign wr_here = wr_fire && wr_in_range && (wr_bank == BANK_SEL_W'(bank));
    assign rd_here = rd_issue && rd_in_range && (rd_bank == BANK_SEL_W'(bank));

    gdr_ram_1p #(
        .WIDTH(DATA_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .en_i     (wr_here || rd_here),
        .we_i     (wr_here),
        .addr_i   (wr_here ? ROW_W'(wr_i.addr >> BANK_SEL_W) : ROW_W'(rd_addr_q >> BANK_SEL_W)),
        .wr_data_i(wr_i.data),
        .rd_data_o(bank_rd_data[bank])
    );

    `GDR_ASSERT(one_access, !(wr_here && rd_here))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_addr_q <= '0;
      rd_left_q <= '0;
      rd_issued_q <= 1'b0;
      rd_range_error_q <= 1'b0;
      rd_last_q <= 1'b0;
      rd_bank_q <= '0;
      ack_q <= 1'b0;
      ack_error_q <= 1'b0;
      wr_error_q <= 1'b0;
    end else begin
      if (rd_req_valid_i && rd_req_ready_o) begin
        rd_active_q <= (rd_req_i.words != '0);
        rd_addr_q   <= rd_req_i.addr;
        rd_left_q   <= rd_req_i.words;
      end else if (rd_issue) begin
        rd_addr_q   <= rd_addr_q + 1'b1;
        rd_left_q   <= rd_left_q - 1'b1;
        rd_active_q <= (rd_left_q != 7'd1);
      end
      rd_issued_q <= rd_issue;
      rd_range_error_q <= !rd_in_range;
      rd_last_q <= (rd_left_q == 7'd1);
      rd_bank_q <= rd_bank;
      ack_q <= wr_fire && wr_i.last;
      if (wr_fire) begin
        ack_error_q <= wr_error_q || !wr_in_range;
        wr_error_q  <= !wr_i.last && (wr_error_q || !wr_in_range);
      end
    end
  end

  // read words leave through a small queue so a stalled consumer never loses one
  assign out_in = '{
          data: rd_range_error_q ? '0 : bank_rd_data[rd_bank_q],
          last: rd_last_q,
          error: rd_range_error_q
      };

  gdr_fifo #(
      .WIDTH($bits(gdr_hm_rdata_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_issued_q),
      .push_ready_o(out_push_ready),
      .push_data_i (out_in),
      .pop_valid_o (rd_data_valid_o),
      .pop_ready_i (rd_data_ready_i),
      .pop_data_o  (rd_data_o),
      .count_o     (out_count)
  );

  assign wr_ack_valid_o = ack_q;
  assign wr_ack_error_o = ack_error_q;

  `GDR_ASSERT(out_never_full, rd_issued_q |-> out_push_ready)
  `GDR_ASSERT_HOLD(rd_req_hold, rd_req_valid_i, rd_req_ready_o, rd_req_i)
  `GDR_ASSERT_KNOWN(rd_valid_known, rd_data_valid_o)
  `GDR_ASSERT_KNOWN(ack_known, wr_ack_valid_o)

endmodule
