`include "gdr_assert.svh"

module gdr_out_cpl
  import gdr_pkg::*;
#(
    parameter int unsigned PEND_DEPTH = 16
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // finished releases in release order
    input  logic                          pend_valid_i,
    output logic                          pend_ready_o,
    input  gdr_cpl_t                      pend_cpl_i,
    input  logic                          pend_output_i,
    input  logic                          pend_slot_valid_i,
    input  logic         [OUT_SLOT_W-1:0] pend_slot_i,
    input  logic                          pend_tb_valid_i,
    input  gdr_harq_tb_t                  pend_tb_i,

    // one pulse per chunk_last beat, in chunk order
    input logic out_done_valid_i,
    input logic out_done_error_i,

    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output gdr_cpl_t cpl_o,

    output logic         harq_tb_valid_o,
    input  logic         harq_tb_ready_i,
    output gdr_harq_tb_t harq_tb_o,

    output logic                  slot_free_valid_o,
    output logic [OUT_SLOT_W-1:0] slot_free_o
);

  // a chunk_last beat leaves before its release is queued here, so one
  // acknowledgement more than the pending records can be outstanding
  localparam int unsigned DONE_DEPTH = PEND_DEPTH + 2;
  localparam int unsigned TB_DEPTH = 2;

  typedef struct packed {
    gdr_cpl_t              cpl;
    logic                  output_written;
    logic                  slot_valid;
    logic [OUT_SLOT_W-1:0] slot;
    logic                  tb_valid;
    gdr_harq_tb_t          tb;
  } pend_t;

  pend_t pend_push;
  pend_t pend_head;
  logic pend_valid;
  logic pend_pop;
  logic done_push_ready;
  logic done_valid;
  logic done_error;
  logic done_pop;
  logic tb_push;
  logic tb_push_ready;
  logic cpl_fire;
  logic slot_free_q;
  logic [OUT_SLOT_W-1:0] slot_free_slot_q;

  always_comb begin
    pend_push.cpl = pend_cpl_i;
    pend_push.output_written = pend_output_i;
    pend_push.slot_valid = pend_slot_valid_i;
    pend_push.slot = pend_slot_i;
    pend_push.tb_valid = pend_tb_valid_i;
    pend_push.tb = pend_tb_i;
  end

  gdr_fifo #(
      .WIDTH($bits(pend_t)),
      .DEPTH(PEND_DEPTH)
  ) u_pend_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(pend_valid_i),
      .push_ready_o(pend_ready_o),
      .push_data_i (pend_push),
      .pop_valid_o (pend_valid),
      .pop_ready_i (pend_pop),
      .pop_data_o  (pend_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gdr_fifo #(
      .WIDTH(1),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(out_done_valid_i),
      .push_ready_o(done_push_ready),
      .push_data_i (out_done_error_i),
      .pop_valid_o (done_valid),
      .pop_ready_i (done_pop),
      .pop_data_o  (done_error),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // completion once the output of the chunk is acknowledged
  assign cpl_valid_o = pend_valid && (!pend_head.output_written || done_valid) &&
      (!pend_head.tb_valid || tb_push_ready);
  assign cpl_fire = cpl_valid_o && cpl_ready_i;
  assign pend_pop = cpl_fire;
  assign done_pop = cpl_fire && pend_head.output_written;
  assign tb_push = cpl_fire && pend_head.tb_valid;

  always_comb begin
    cpl_o = pend_head.cpl;
    if (pend_head.output_written && done_error) begin
      cpl_o.status = ST_ERR_OUT_BUS;
    end
  end

  gdr_fifo #(
      .WIDTH($bits(gdr_harq_tb_t)),
      .DEPTH(TB_DEPTH)
  ) u_tb_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(tb_push),
      .push_ready_o(tb_push_ready),
      .push_data_i (pend_head.tb),
      .pop_valid_o (harq_tb_valid_o),
      .pop_ready_i (harq_tb_ready_i),
      .pop_data_o  (harq_tb_o),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // the slot returns after its completion has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= 1'b0;
      slot_free_slot_q <= '0;
    end else begin
      slot_free_q <= cpl_fire && pend_head.slot_valid;
      if (cpl_fire) begin
        slot_free_slot_q <= pend_head.slot;
      end
    end
  end

  assign slot_free_valid_o = slot_free_q;
  assign slot_free_o = slot_free_slot_q;

  `GDR_ASSERT(out_done_room, out_done_valid_i |-> done_push_ready)
  `GDR_ASSERT(output_has_ok_status,
              (pend_valid_i && pend_output_i) |-> (pend_cpl_i.status == ST_OK))
  `GDR_ASSERT_HOLD(cpl_hold, cpl_valid_o, cpl_ready_i, cpl_o)
  `GDR_ASSERT_HOLD(harq_tb_hold, harq_tb_valid_o, harq_tb_ready_i, harq_tb_o)
  `GDR_ASSERT_HOLD(pend_in_hold, pend_valid_i, pend_ready_o, pend_push)
  `GDR_ASSERT_KNOWN(cpl_valid_known, cpl_valid_o)
  `GDR_ASSERT_KNOWN(harq_tb_valid_known, harq_tb_valid_o)
  `GDR_ASSERT_KNOWN(slot_free_known, slot_free_valid_o)

endmodule
