`include "gdr_assert.svh"

module gdr_rr_stage
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input  logic                                               clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [            1:0]                             clear_i,
    input  logic                                               a_half_i,
    input  logic [STAGE_BANKS-1:0]                             op_valid_i,
    input  logic [STAGE_BANKS-1:0][     WORD_W-3:0]            op_addr_i,
    input  logic [STAGE_BANKS-1:0][      COL_W-1:0]            op_col_i,
    input  logic [STAGE_BANKS-1:0][BLOCK_LANES-1:0][LLR_W-1:0] op_data_i,
    output logic                                               a_idle_o,
    input  logic                                               b_rd_valid_i,
    input  logic                                               b_half_i,
    input  logic [     WORD_W-1:0]                             b_word_i,
    input  logic                                               b_second_i,
    output logic [            1:0][BLOCK_LANES-1:0][ACC_W-1:0] b_data_o,
    output logic [            1:0][   MAX_COLS-1:0]            col_written_o
);

  localparam int unsigned NB_MAX = (LANES + BLOCK_LANES - 1) / BLOCK_LANES;
  localparam int unsigned BANK_DEPTH = (BUF_COLS * NB_MAX + STAGE_BANKS - 1) / STAGE_BANKS;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);

  logic [STAGE_BANKS-1:0][1:0] rd_en;
  logic [STAGE_BANKS-1:0][1:0][BANK_AW-1:0] rd_addr;
  logic [STAGE_BANKS-1:0][1:0] rd_written;
  logic rd_half;
  logic [STAGE_BANKS-1:0][BLOCK_LANES-1:0][ACC_W-1:0] rd_data;
  logic [STAGE_BANKS-1:0] stage_valid;
  logic [STAGE_BANKS-1:0] write_valid;
  logic [STAGE_BANKS-1:0] write_half;

  // one bank of both halves per instance
  for (genvar bank = 0; bank < STAGE_BANKS; bank++) begin : g_bank
    gdr_rr_stage_bank #(
        .LANES(LANES)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear_i),
        .a_half_i     (a_half_i),
        .op_valid_i   (op_valid_i[bank]),
        .op_addr_i    (BANK_AW'(op_addr_i[bank])),
        .op_data_i    (op_data_i[bank]),
        .rd_en_i      (rd_en[bank]),
        .rd_addr_i    (rd_addr[bank]),
        .rd_written_o (rd_written[bank]),
        .rd_half_i    (rd_half),
        .rd_data_o    (rd_data[bank]),
        .stage_valid_o(stage_valid[bank]),
        .write_valid_o(write_valid[bank]),
        .write_half_o (write_half[bank])
    );
  end

  // read ports, phase b select and column flags
  gdr_rr_stage_read #(
      .LANES(LANES)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .a_half_i     (a_half_i),
      .op_valid_i   (op_valid_i),
      .op_addr_i    (op_addr_i),
      .op_col_i     (op_col_i),
      .b_rd_valid_i (b_rd_valid_i),
      .b_half_i     (b_half_i),
      .b_word_i     (b_word_i),
      .b_second_i   (b_second_i),
      .rd_en_o      (rd_en),
      .rd_addr_o    (rd_addr),
      .rd_written_i (rd_written),
      .rd_half_o    (rd_half),
      .rd_data_i    (rd_data),
      .b_data_o     (b_data_o),
      .col_written_o(col_written_o)
  );

  assign a_idle_o = !(|op_valid_i) && !(|stage_valid) && !(|write_valid);

  `GDR_ASSERT(clear_when_idle, (|clear_i) |-> !(|stage_valid) && !(|write_valid))

  for (genvar bank = 0; bank < STAGE_BANKS; bank++) begin : g_check
    `GDR_ASSERT(no_write_into_read_half,
                (b_rd_valid_i && write_valid[bank]) |-> (b_half_i != write_half[bank]))
  end

endmodule
