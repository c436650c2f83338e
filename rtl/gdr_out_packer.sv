`include "gdr_assert.svh"

module gdr_out_packer
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic                  clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_QUEUES-1:0] flush_active_i,

    input  logic          register_valid_i,
    output logic          register_ready_o,
    input  gdr_dispatch_t register_i,

    input logic          done_valid_i[NUM_ENGINES],
    input gdr_eng_done_t done_i      [NUM_ENGINES],

    input  logic                  rd_valid_i[NUM_ENGINES],
    output logic                  rd_ready_o[NUM_ENGINES],
    input  logic [OUT_SLOT_W-1:0] rd_slot_i [NUM_ENGINES],
    input  logic [     COL_W-1:0] rd_col_i  [NUM_ENGINES],
    input  logic [     LANES-1:0] rd_bits_i [NUM_ENGINES],
    input  logic                  rd_last_i [NUM_ENGINES],

    input  logic           harq_done_valid_i,
    output logic           harq_done_ready_o,
    input  gdr_harq_done_t harq_done_i,

    output logic         harq_tb_valid_o,
    input  logic         harq_tb_ready_i,
    output gdr_harq_tb_t harq_tb_o,

    output logic                  slot_free_valid_o,
    output logic [OUT_SLOT_W-1:0] slot_free_o,

    output logic          out_valid_o,
    input  logic          out_ready_i,
    output gdr_out_beat_t out_o,
    input  logic          out_done_valid_i,
    input  logic          out_done_error_i,

    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output gdr_cpl_t cpl_o
);

  localparam int unsigned SLOT_ADDR_W = $clog2(OUT_SLOTS * MAX_INFO_COLS);

  logic                           filled_valid;
  logic         [ OUT_SLOT_W-1:0] filled_slot;
  logic                           slot_rd_en;
  logic         [SLOT_ADDR_W-1:0] slot_rd_addr;
  logic         [      LANES-1:0] slot_rd_data;

  logic                           rel_valid;
  logic                           rel_ready;
  gdr_cpl_t                       rel_cpl;
  gdr_jid_t                       rel_jid;
  logic                           rel_has_slot;
  logic         [ OUT_SLOT_W-1:0] rel_slot;
  logic         [       ZC_W-1:0] rel_zc;
  logic         [        K_W-1:0] rel_kprime;
  logic         [       CB_W-1:0] rel_cb_count;
  logic         [       CB_W-1:0] rel_cb_index;
  logic                           rel_tb_crc16;
  logic         [     PROC_W-1:0] rel_harq_proc;
  logic         [     ADDR_W-1:0] rel_out_addr;

  logic                           pend_valid;
  logic                           pend_ready;
  gdr_cpl_t                       pend_cpl;
  logic                           pend_output;
  logic                           pend_slot_valid;
  logic         [ OUT_SLOT_W-1:0] pend_slot;
  logic                           pend_tb_valid;
  gdr_harq_tb_t                   pend_tb;

  // completion order and release
  gdr_out_order u_order (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_active_i   (flush_active_i),
      .register_valid_i (register_valid_i),
      .register_ready_o (register_ready_o),
      .register_i       (register_i),
      .done_valid_i     (done_valid_i),
      .done_i           (done_i),
      .filled_valid_i   (filled_valid),
      .filled_slot_i    (filled_slot),
      .harq_done_valid_i(harq_done_valid_i),
      .harq_done_ready_o(harq_done_ready_o),
      .harq_done_i      (harq_done_i),
      .rel_valid_o      (rel_valid),
      .rel_ready_i      (rel_ready),
      .rel_cpl_o        (rel_cpl),
      .rel_jid_o        (rel_jid),
      .rel_has_slot_o   (rel_has_slot),
      .rel_slot_o       (rel_slot),
      .rel_zc_o         (rel_zc),
      .rel_kprime_o     (rel_kprime),
      .rel_cb_count_o   (rel_cb_count),
      .rel_cb_index_o   (rel_cb_index),
      .rel_tb_crc16_o   (rel_tb_crc16),
      .rel_harq_proc_o  (rel_harq_proc),
      .rel_out_addr_o   (rel_out_addr)
  );

  // output slots
  gdr_out_slots #(
      .LANES      (LANES),
      .SLOT_ADDR_W(SLOT_ADDR_W)
  ) u_slots (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_valid_i    (rd_valid_i),
      .rd_ready_o    (rd_ready_o),
      .rd_slot_i     (rd_slot_i),
      .rd_col_i      (rd_col_i),
      .rd_bits_i     (rd_bits_i),
      .rd_last_i     (rd_last_i),
      .filled_valid_o(filled_valid),
      .filled_slot_o (filled_slot),
      .read_en_i     (slot_rd_en),
      .read_addr_i   (slot_rd_addr),
      .read_data_o   (slot_rd_data)
  );

  // crc checks and desegmentation
  gdr_out_deseg #(
      .LANES      (LANES),
      .SLOT_ADDR_W(SLOT_ADDR_W)
  ) u_deseg (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rel_valid_i      (rel_valid),
      .rel_ready_o      (rel_ready),
      .rel_cpl_i        (rel_cpl),
      .rel_jid_i        (rel_jid),
      .rel_has_slot_i   (rel_has_slot),
      .rel_slot_i       (rel_slot),
      .rel_zc_i         (rel_zc),
      .rel_kprime_i     (rel_kprime),
      .rel_cb_count_i   (rel_cb_count),
      .rel_cb_index_i   (rel_cb_index),
      .rel_tb_crc16_i   (rel_tb_crc16),
      .rel_harq_proc_i  (rel_harq_proc),
      .rel_out_addr_i   (rel_out_addr),
      .slot_rd_en_o     (slot_rd_en),
      .slot_rd_addr_o   (slot_rd_addr),
      .slot_rd_data_i   (slot_rd_data),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (out_o),
      .pend_valid_o     (pend_valid),
      .pend_ready_i     (pend_ready),
      .pend_cpl_o       (pend_cpl),
      .pend_output_o    (pend_output),
      .pend_slot_valid_o(pend_slot_valid),
      .pend_slot_o      (pend_slot),
      .pend_tb_valid_o  (pend_tb_valid),
      .pend_tb_o        (pend_tb)
  );

  // completions, harq transport-block ends and slot returns
  gdr_out_cpl u_cpl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .pend_valid_i     (pend_valid),
      .pend_ready_o     (pend_ready),
      .pend_cpl_i       (pend_cpl),
      .pend_output_i    (pend_output),
      .pend_slot_valid_i(pend_slot_valid),
      .pend_slot_i      (pend_slot),
      .pend_tb_valid_i  (pend_tb_valid),
      .pend_tb_i        (pend_tb),
      .out_done_valid_i (out_done_valid_i),
      .out_done_error_i (out_done_error_i),
      .cpl_valid_o      (cpl_valid_o),
      .cpl_ready_i      (cpl_ready_i),
      .cpl_o            (cpl_o),
      .harq_tb_valid_o  (harq_tb_valid_o),
      .harq_tb_ready_i  (harq_tb_ready_i),
      .harq_tb_o        (harq_tb_o),
      .slot_free_valid_o(slot_free_valid_o),
      .slot_free_o      (slot_free_o)
  );

  `GDR_ASSERT_HOLD(out_hold, out_valid_o, out_ready_i, out_o)
  `GDR_ASSERT_HOLD(cpl_hold, cpl_valid_o, cpl_ready_i, cpl_o)
  `GDR_ASSERT(out_addr_aligned, out_valid_o |-> (out_o.addr[4:0] == 5'd0))
  `GDR_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `GDR_ASSERT_KNOWN(register_ready_known, register_ready_o)

endmodule
