`include "gdr_assert.svh"

module gdr_harq_wb
  import gdr_pkg::*;
#(
    parameter  int unsigned NUM_CTX = 16,
    localparam int unsigned CTX_W   = $clog2(NUM_CTX)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NUM_QUEUES-1:0] flush_active_i,

    // jobs in dispatch order
    input  logic             job_valid_i,
    output logic             job_ready_o,
    input  logic [CTX_W-1:0] job_ctx_i,

    input gdr_jid_t                                          ctx_jid_i    [NUM_CTX],
    input gdr_harq_act_e                                     ctx_act_i    [NUM_CTX],
    input logic          [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] ctx_page_i   [NUM_CTX],
    input logic          [     NUM_CTX-1:0]                  ctx_dropped_i,
    input logic          [     NUM_CTX-1:0]                  ctx_error_i,

    input  logic         wb_valid_i,
    output logic         wb_ready_o,
    input  gdr_harq_wb_t wb_i,

    output logic          hm_wr_valid_o,
    input  logic          hm_wr_ready_i,
    output gdr_hm_wdata_t hm_wr_o,
    input  logic          hm_wr_ack_valid_i,
    input  logic          hm_wr_ack_error_i,

    output logic                 page_valid_o,
    output logic [    CTX_W-1:0] page_ctx_o,
    output logic [CB_PAGE_W-1:0] page_slot_o,
    output logic                 last_valid_o,
    output logic [    CTX_W-1:0] last_ctx_o,
    output logic                 ack_valid_o,
    output logic [    CTX_W-1:0] ack_ctx_o,
    output logic                 ack_error_o
);

  localparam int unsigned ACK_DEPTH = 16;

  logic in_job_q;
  logic discard_q;
  logic out_valid_q;
  gdr_hm_wdata_t out_q;

  logic [CTX_W-1:0] ctx;
  logic discard;
  logic write_beat;
  logic page_end;
  logic out_free;
  logic ack_ready;
  logic ack_valid;
  logic [CTX_W-1:0] ack_ctx;
  logic accept;

  assign ctx = job_ctx_i;

  // suppression is decided on the first beat and holds for the whole job
  assign discard = in_job_q ? discard_q
                 : (ctx_act_i[ctx] == HARQ_NONE) || ctx_dropped_i[ctx] || ctx_error_i[ctx]
                   || flush_active_i[ctx_jid_i[ctx].queue];
  assign write_beat = !discard && !wb_i.empty;
  assign page_end = (wb_i.word == 6'd63);
  assign out_free = !out_valid_q || hm_wr_ready_i;

  always_comb begin
    wb_ready_o = 1'b0;
    if (job_valid_i) begin
      if (!write_beat) begin
        wb_ready_o = 1'b1;
      end else begin
        wb_ready_o = out_free && (!page_end || ack_ready);
      end
    end
  end

  assign accept = wb_valid_i && wb_ready_o;
  assign job_ready_o = accept && wb_i.last;

  assign page_valid_o = accept && write_beat && page_end;
  assign page_ctx_o = ctx;
  assign page_slot_o = wb_i.page;
  assign last_valid_o = accept && wb_i.last;
  assign last_ctx_o = ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_job_q <= 1'b0;
      discard_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (accept) begin
        in_job_q  <= !wb_i.last;
        discard_q <= discard;
      end
      if (accept && write_beat) begin
        out_valid_q <= 1'b1;
      end else if (hm_wr_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept && write_beat) begin
      out_q <= '{addr: {ctx_page_i[ctx][wb_i.page], wb_i.word}, data: wb_i.data, last: page_end};
    end
  end

  assign hm_wr_valid_o = out_valid_q;
  assign hm_wr_o = out_q;

  // one acknowledgement per page, in issue order
  gdr_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(ACK_DEPTH)
  ) u_ack (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(page_valid_o),
      .push_ready_o(ack_ready),
      .push_data_i (ctx),
      .pop_valid_o (ack_valid),
      .pop_ready_i (hm_wr_ack_valid_i),
      .pop_data_o  (ack_ctx),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign ack_valid_o = hm_wr_ack_valid_i;
  assign ack_ctx_o   = ack_ctx;
  assign ack_error_o = hm_wr_ack_error_i;

  `GDR_ASSERT_HOLD(wr_hold, hm_wr_valid_o, hm_wr_ready_i, hm_wr_o)
  `GDR_ASSERT(ack_expected, hm_wr_ack_valid_i |-> ack_valid)
  `GDR_ASSERT(wb_for_head_job, (wb_valid_i && job_valid_i) |-> (wb_i.jid == ctx_jid_i[ctx]))
  `GDR_ASSERT(wb_after_reservation, wb_valid_i |-> job_valid_i)
  `GDR_ASSERT_KNOWN(wr_valid_known, hm_wr_valid_o)

endmodule
