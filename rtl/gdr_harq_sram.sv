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
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_BANKS = BANKS / GROUPS;
  localparam int unsigned GROUP_SEL_W = $clog2(GROUPS);
  localparam int unsigned LOCAL_SEL_W = $clog2(GROUP_BANKS);
  localparam int unsigned WORDS = PAGE_COUNT * HARQ_PAGE_WORDS;
  localparam int unsigned BANK_DEPTH = WORDS / BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_DEPTH);
  // a word stays counted from its issue until the consumer takes it, six cycles at full rate
  localparam int unsigned OUT_DEPTH = 6;
  localparam int unsigned CREDITS = OUT_DEPTH + 1;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    logic                   valid;
    logic                   last;
    logic                   error;
    logic [GROUP_SEL_W-1:0] group;
  } rd_stage_t;

  logic open_q;
  logic wr_valid_q;
  gdr_hm_wdata_t wr_q;
  logic ack_q;
  logic ack_error_q;
  logic wr_error_q;
  logic rd_active_q;
  logic [HARQ_ADDR_W-1:0] rd_addr_q;
  logic [6:0] rd_left_q;
  logic [CREDIT_W-1:0] held_q;
  rd_stage_t rd_a_q;
  rd_stage_t rd_b_q;
  rd_stage_t rd_c_q;
  rd_stage_t rd_d_q;
  logic out_valid_q;
  gdr_hm_rdata_t out_q;

  logic wr_in_range;
  logic wr_take;
  logic [BANK_SEL_W-1:0] wr_bank;
  logic [BANK_SEL_W-1:0] rd_bank;
  logic rd_in_range;
  logic rd_issue;
  logic rd_accept;
  logic [GROUPS-1:0] group_read;
  logic [DATA_W-1:0] group_word[GROUPS];
  logic out_push_ready;
  gdr_hm_rdata_t out_in;
  logic queue_valid;
  gdr_hm_rdata_t queue_data;
  logic [OUT_CNT_W-1:0] queue_count;
  logic out_load;
  logic out_pop;

  // ports stay closed until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // port registers
  assign wr_ready_o = open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_i && wr_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    wr_q <= wr_i;
  end

  assign wr_bank = wr_q.addr[BANK_SEL_W-1:0];
  assign wr_in_range = (32'(wr_q.addr) < WORDS);
  assign wr_take = wr_valid_q && wr_in_range;

  // write acknowledgement
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      ack_error_q <= 1'b0;
      wr_error_q <= 1'b0;
    end else begin
      ack_q <= wr_valid_q && wr_q.last;
      if (wr_valid_q) begin
        ack_error_q <= wr_error_q || !wr_in_range;
        wr_error_q  <= !wr_q.last && (wr_error_q || !wr_in_range);
      end
    end
  end

  // Reads are arbitrated against the registered write, and both then take the same
  // two stages to the bank, so a write that wins its bank is also there first.
  assign rd_bank = rd_addr_q[BANK_SEL_W-1:0];
  assign rd_in_range = (32'(rd_addr_q) < WORDS);
  assign rd_issue = rd_active_q && (32'(held_q) < CREDITS) && !(wr_take && (wr_bank == rd_bank));
  assign rd_req_ready_o = open_q && (!rd_active_q || (rd_issue && rd_left_q == 7'd1));
  assign rd_accept = rd_req_valid_i && rd_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_addr_q   <= '0;
      rd_left_q   <= '0;
    end else begin
      if (rd_accept) begin
        rd_active_q <= (rd_req_i.words != '0);
        rd_addr_q   <= rd_req_i.addr;
        rd_left_q   <= rd_req_i.words;
      end else if (rd_issue) begin
        rd_addr_q   <= rd_addr_q + 1'b1;
        rd_left_q   <= rd_left_q - 1'b1;
        rd_active_q <= (rd_left_q != 7'd1);
      end
    end
  end

  // read word tags, issue to queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_a_q <= '0;
      rd_b_q <= '0;
      rd_c_q <= '0;
      rd_d_q <= '0;
    end else begin
      rd_a_q <= '{
          valid: rd_issue,
          last: (rd_left_q == 7'd1),
          error: !rd_in_range,
          group: rd_bank[BANK_SEL_W-1:LOCAL_SEL_W]
      };
      rd_b_q <= rd_a_q;
      rd_c_q <= rd_b_q;
      rd_d_q <= rd_c_q;
    end
  end

  // Every group has its own copy of the write and of the read address, placed beside its
  // four banks, and registers its read word before the long way back to the queue. Each
  // bank's read data is registered beside its macro first, because the unbuffered macro
  // output could not reach a group select placed between four banks within the cycle.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    logic [GROUP_BANKS-1:0] wr_en_q;
    logic [GROUP_BANKS-1:0] rd_en_q;
    logic [ROW_W-1:0] wr_row_q;
    logic [DATA_W-1:0] wr_data_q;
    logic [ROW_W-1:0] rd_row_q;
    logic [LOCAL_SEL_W-1:0] rd_local_q;
    logic [GROUP_BANKS-1:0] bank_hit_q;
    logic [DATA_W-1:0] bank_word_q[GROUP_BANKS];
    logic rd_hit_q;
    logic [LOCAL_SEL_W-1:0] rd_pick_q;
    logic [LOCAL_SEL_W-1:0] rd_select_q;
    logic [DATA_W-1:0] rd_word_q;
    logic wr_here;
    logic rd_here;
    logic [DATA_W-1:0] bank_rd_data[GROUP_BANKS];

    assign wr_here = wr_take && (wr_bank[BANK_SEL_W-1:LOCAL_SEL_W] == GROUP_SEL_W'(group));
    assign rd_here = rd_issue && rd_in_range
                  && (rd_bank[BANK_SEL_W-1:LOCAL_SEL_W] == GROUP_SEL_W'(group));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_en_q <= '0;
        rd_en_q <= '0;
        bank_hit_q <= '0;
        rd_hit_q <= 1'b0;
      end else begin
        for (int unsigned local_bank = 0; local_bank < GROUP_BANKS; local_bank++) begin
          wr_en_q[local_bank] <= wr_here && (wr_bank[LOCAL_SEL_W-1:0] == LOCAL_SEL_W'(local_bank));
          rd_en_q[local_bank] <= rd_here && (rd_bank[LOCAL_SEL_W-1:0] == LOCAL_SEL_W'(local_bank));
        end
        bank_hit_q <= rd_en_q;
        rd_hit_q   <= |bank_hit_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_here) begin
        wr_row_q  <= ROW_W'(wr_q.addr >> BANK_SEL_W);
        wr_data_q <= wr_q.data;
      end
      if (rd_here) begin
        rd_row_q   <= ROW_W'(rd_addr_q >> BANK_SEL_W);
        rd_local_q <= rd_bank[LOCAL_SEL_W-1:0];
      end
      rd_pick_q   <= rd_local_q;
      rd_select_q <= rd_pick_q;
      for (int unsigned local_bank = 0; local_bank < GROUP_BANKS; local_bank++) begin
        if (bank_hit_q[local_bank]) begin
          bank_word_q[local_bank] <= bank_rd_data[local_bank];
        end
      end
      if (rd_hit_q) begin
        rd_word_q <= bank_word_q[rd_select_q];
      end
    end

    for (genvar local_bank = 0; local_bank < GROUP_BANKS; local_bank++) begin : g_bank
      gdr_ram_1p #(
          .WIDTH(DATA_W),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .en_i     (wr_en_q[local_bank] || rd_en_q[local_bank]),
          .we_i     (wr_en_q[local_bank]),
          .addr_i   (wr_en_q[local_bank] ? wr_row_q : rd_row_q),
          .wr_data_i(wr_data_q),
          .rd_data_o(bank_rd_data[local_bank])
      );

      `GDR_ASSERT(one_access, !(wr_en_q[local_bank] && rd_en_q[local_bank]))
    end

    assign group_read[group] = |rd_en_q;
    assign group_word[group] = rd_word_q;

    `GDR_ASSERT(one_write_bank, $onehot0(wr_en_q))
    `GDR_ASSERT(one_read_bank, $onehot0(rd_en_q))
  end

  // read words wait in a queue whose head is taken into the output register
  assign out_in = '{
          data: rd_d_q.error ? '0 : group_word[rd_d_q.group],
          last: rd_d_q.last,
          error: rd_d_q.error
      };

  gdr_fifo #(
      .WIDTH($bits(gdr_hm_rdata_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(rd_d_q.valid),
      .push_ready_o(out_push_ready),
      .push_data_i (out_in),
      .pop_valid_o (queue_valid),
      .pop_ready_i (out_load),
      .pop_data_o  (queue_data),
      .count_o     (queue_count)
  );

  assign out_load = !out_valid_q || rd_data_ready_i;
  assign out_pop  = out_valid_q && rd_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      held_q <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= queue_valid;
      end
      held_q <= held_q + CREDIT_W'(rd_issue) - CREDIT_W'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && queue_valid) begin
      out_q <= queue_data;
    end
  end

  assign rd_data_valid_o = out_valid_q;
  assign rd_data_o = out_q;
  assign wr_ack_valid_o = ack_q;
  assign wr_ack_error_o = ack_error_q;

  `GDR_ASSERT(out_never_full, rd_d_q.valid |-> out_push_ready)
  `GDR_ASSERT(held_in_range, 32'(held_q) <= CREDITS)
  `GDR_ASSERT(
      held_counts_words,
      32'(held_q) == 32'(rd_a_q.valid) + 32'(rd_b_q.valid) + 32'(rd_c_q.valid) + 32'(rd_d_q.valid) + 32'(queue_count) + 32'(out_valid_q))
  `GDR_ASSERT(one_group_read, $onehot0(group_read))
  `GDR_ASSERT(word_was_read, (rd_a_q.valid && !rd_a_q.error) |-> group_read[rd_a_q.group])
  `GDR_ASSERT_HOLD(rd_req_hold, rd_req_valid_i, rd_req_ready_o, rd_req_i)
  `GDR_ASSERT_HOLD(rd_data_hold, rd_data_valid_o, rd_data_ready_i, rd_data_o)
  `GDR_ASSERT_KNOWN(rd_valid_known, rd_data_valid_o)
  `GDR_ASSERT_KNOWN(ack_known, wr_ack_valid_o)

endmodule
