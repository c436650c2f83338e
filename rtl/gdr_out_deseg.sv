`include "gdr_assert.svh"

module gdr_out_deseg
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned SLOT_ADDR_W = $clog2(OUT_SLOTS * MAX_INFO_COLS)
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // released job
    input  logic                      rel_valid_i,
    output logic                      rel_ready_o,
    input  gdr_cpl_t                  rel_cpl_i,
    input  gdr_jid_t                  rel_jid_i,
    input  logic                      rel_has_slot_i,
    input  logic     [OUT_SLOT_W-1:0] rel_slot_i,
    input  logic     [      ZC_W-1:0] rel_zc_i,
    input  logic     [       K_W-1:0] rel_kprime_i,
    input  logic     [      CB_W-1:0] rel_cb_count_i,
    input  logic     [      CB_W-1:0] rel_cb_index_i,
    input  logic                      rel_tb_crc16_i,
    input  logic     [    PROC_W-1:0] rel_harq_proc_i,
    input  logic     [    ADDR_W-1:0] rel_out_addr_i,

    // slot memory
    output logic                   slot_rd_en_o,
    output logic [SLOT_ADDR_W-1:0] slot_rd_addr_o,
    input  logic [      LANES-1:0] slot_rd_data_i,

    // output beats
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output gdr_out_beat_t out_o,

    // finished release, waiting for its output acknowledgement
    output logic                          pend_valid_o,
    input  logic                          pend_ready_i,
    output gdr_cpl_t                      pend_cpl_o,
    output logic                          pend_output_o,
    output logic                          pend_slot_valid_o,
    output logic         [OUT_SLOT_W-1:0] pend_slot_o,
    output logic                          pend_tb_valid_o,
    output gdr_harq_tb_t                  pend_tb_o
);

  localparam int unsigned WORD_INDEX_W = 6;

  // gather
  logic                           gather_start;
  logic        [             7:0] gather_fill;
  logic        [      DATA_W-1:0] gather_carry;
  logic        [ SLOT_ADDR_W-1:0] gather_base;
  logic        [        ZC_W-1:0] gather_zc;
  logic        [         K_W-1:0] gather_kprime;
  logic                           gather_busy;
  logic                           word_ready;
  logic                           word_valid;
  logic        [      DATA_W-1:0] word_data;
  logic        [WORD_INDEX_W-1:0] word_index;
  logic                           word_final;

  // bit carry
  logic                           carry_accept;
  logic                           carry_capture;
  logic                           carry_write;

  // release context
  gdr_jid_t                       ctx_jid;
  logic        [       TAG_W-1:0] ctx_tag;
  gdr_status_e                    ctx_status;
  logic                           ctx_multi;
  logic                           ctx_last;
  logic                           ctx_ok;
  logic                           ctx_tb_crc16;
  logic                           out_on;
  logic        [            23:0] crc_base;
  logic        [             7:0] fill;
  logic        [WORD_INDEX_W-1:0] pe_word;
  logic        [             7:0] pe_rem;
  logic                           has_output;
  logic        [WORD_INDEX_W-1:0] last_word;
  logic        [             8:0] last_bits;
  logic        [             4:0] lo_byte;
  logic        [             5:0] hi_byte;
  logic        [      ADDR_W-6:0] out_base;
  logic                           words_done;

  // crc results and the held last beat
  logic                           cb_ok;
  logic                           tb_ok;
  logic        [            23:0] tb_crc;
  logic                           last_valid;

  gdr_out_deseg_ctrl #(
      .SLOT_ADDR_W (SLOT_ADDR_W),
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_ctrl (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rel_valid_i      (rel_valid_i),
      .rel_ready_o      (rel_ready_o),
      .rel_cpl_i        (rel_cpl_i),
      .rel_jid_i        (rel_jid_i),
      .rel_has_slot_i   (rel_has_slot_i),
      .rel_slot_i       (rel_slot_i),
      .rel_zc_i         (rel_zc_i),
      .rel_kprime_i     (rel_kprime_i),
      .rel_cb_count_i   (rel_cb_count_i),
      .rel_cb_index_i   (rel_cb_index_i),
      .rel_tb_crc16_i   (rel_tb_crc16_i),
      .rel_harq_proc_i  (rel_harq_proc_i),
      .rel_out_addr_i   (rel_out_addr_i),
      .gather_start_o   (gather_start),
      .gather_fill_o    (gather_fill),
      .gather_base_o    (gather_base),
      .gather_zc_o      (gather_zc),
      .gather_kprime_o  (gather_kprime),
      .gather_busy_i    (gather_busy),
      .word_valid_i     (word_valid),
      .word_index_i     (word_index),
      .word_final_i     (word_final),
      .carry_accept_o   (carry_accept),
      .carry_capture_o  (carry_capture),
      .carry_write_o    (carry_write),
      .ctx_jid_o        (ctx_jid),
      .ctx_tag_o        (ctx_tag),
      .ctx_status_o     (ctx_status),
      .ctx_multi_o      (ctx_multi),
      .ctx_last_o       (ctx_last),
      .ctx_ok_o         (ctx_ok),
      .ctx_tb_crc16_o   (ctx_tb_crc16),
      .out_on_o         (out_on),
      .crc_base_o       (crc_base),
      .fill_o           (fill),
      .pe_word_o        (pe_word),
      .pe_rem_o         (pe_rem),
      .has_output_o     (has_output),
      .last_word_o      (last_word),
      .last_bits_o      (last_bits),
      .lo_byte_o        (lo_byte),
      .hi_byte_o        (hi_byte),
      .out_base_o       (out_base),
      .words_done_o     (words_done),
      .cb_ok_i          (cb_ok),
      .tb_ok_i          (tb_ok),
      .tb_crc_i         (tb_crc),
      .last_valid_i     (last_valid),
      .pend_valid_o     (pend_valid_o),
      .pend_ready_i     (pend_ready_i),
      .pend_cpl_o       (pend_cpl_o),
      .pend_output_o    (pend_output_o),
      .pend_slot_valid_o(pend_slot_valid_o),
      .pend_slot_o      (pend_slot_o),
      .pend_tb_valid_o  (pend_tb_valid_o),
      .pend_tb_o        (pend_tb_o)
  );

  gdr_out_deseg_carry u_carry (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .accept_i     (carry_accept),
      .read_queue_i (rel_jid_i.queue),
      .read_data_o  (gather_carry),
      .capture_i    (carry_capture),
      .word_data_i  (word_data),
      .write_i      (carry_write),
      .write_queue_i(ctx_jid.queue)
  );

  gdr_out_gather #(
      .LANES       (LANES),
      .SLOT_ADDR_W (SLOT_ADDR_W),
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (gather_start),
      .fill_i        (gather_fill),
      .carry_i       (gather_carry),
      .base_i        (gather_base),
      .zc_i          (gather_zc),
      .kprime_i      (gather_kprime),
      .busy_o        (gather_busy),
      .slot_rd_en_o  (slot_rd_en_o),
      .slot_rd_addr_o(slot_rd_addr_o),
      .slot_rd_data_i(slot_rd_data_i),
      .word_ready_i  (word_ready),
      .word_valid_o  (word_valid),
      .word_data_o   (word_data),
      .word_index_o  (word_index),
      .word_final_o  (word_final)
  );

  gdr_out_deseg_crc #(
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_crc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (gather_start),
      .init_i      (crc_base),
      .multi_i     (ctx_multi),
      .last_i      (ctx_last),
      .ok_i        (ctx_ok),
      .tb_crc16_i  (ctx_tb_crc16),
      .out_on_i    (out_on),
      .fill_i      (fill),
      .pe_word_i   (pe_word),
      .pe_rem_i    (pe_rem),
      .word_valid_i(word_valid),
      .word_data_i (word_data),
      .word_index_i(word_index),
      .cb_ok_o     (cb_ok),
      .tb_ok_o     (tb_ok),
      .tb_crc_o    (tb_crc)
  );

  gdr_out_deseg_beat #(
      .WORD_INDEX_W(WORD_INDEX_W)
  ) u_beat (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_valid_i(word_valid),
      .word_data_i (word_data),
      .word_index_i(word_index),
      .word_ready_o(word_ready),
      .jid_i       (ctx_jid),
      .tag_i       (ctx_tag),
      .status_i    (ctx_status),
      .tb_last_i   (ctx_last),
      .has_output_i(has_output),
      .last_word_i (last_word),
      .last_bits_i (last_bits),
      .lo_byte_i   (lo_byte),
      .hi_byte_i   (hi_byte),
      .out_base_i  (out_base),
      .words_done_i(words_done),
      .cb_ok_i     (cb_ok),
      .tb_ok_i     (tb_ok),
      .out_valid_o (out_valid_o),
      .out_ready_i (out_ready_i),
      .out_o       (out_o),
      .last_valid_o(last_valid)
  );

`ifndef SYNTHESIS
  int unsigned payload_words;
  int unsigned slot_end;

  assign payload_words = 32'(pe_word) + 32'(pe_rem != '0);
  assign slot_end = 32'(gather_base) + MAX_INFO_COLS;
`endif

  // gathered words reach the payload end and the last output byte
  `GDR_ASSERT(final_word_covers_payload,
              (word_valid && word_final && out_on) |-> (32'(word_index) + 1 >= payload_words))
  `GDR_ASSERT(final_word_covers_output,
              (word_valid && word_final && has_output) |-> (word_index >= last_word))

  `GDR_ASSERT(slot_read_in_slot,
              slot_rd_en_o |-> (slot_rd_addr_o >= gather_base) && (32'(slot_rd_addr_o) < slot_end))
  `GDR_ASSERT(finish_after_gather, pend_valid_o |-> !gather_busy)
  `GDR_ASSERT_KNOWN(rel_ready_known, rel_ready_o)
  `GDR_ASSERT_KNOWN(slot_rd_en_known, slot_rd_en_o)

endmodule
