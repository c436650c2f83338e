`include "gdr_assert.svh"

module gdr_out_deseg_ctrl
  import gdr_pkg::*;
#(
    parameter int unsigned SLOT_ADDR_W  = $clog2(OUT_SLOTS * MAX_INFO_COLS),
    parameter int unsigned WORD_INDEX_W = 6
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

    // gather of one code block
    output logic                   gather_start_o,
    output logic [            7:0] gather_fill_o,
    output logic [SLOT_ADDR_W-1:0] gather_base_o,
    output logic [       ZC_W-1:0] gather_zc_o,
    output logic [        K_W-1:0] gather_kprime_o,
    input  logic                   gather_busy_i,

    // gathered words
    input logic                    word_valid_i,
    input logic [WORD_INDEX_W-1:0] word_index_i,
    input logic                    word_final_i,

    // bit carry of the open transport block
    output logic carry_accept_o,
    output logic carry_capture_o,
    output logic carry_write_o,

    // release context for the crc checks and the beats
    output gdr_jid_t                       ctx_jid_o,
    output logic        [       TAG_W-1:0] ctx_tag_o,
    output gdr_status_e                    ctx_status_o,
    output logic                           ctx_multi_o,
    output logic                           ctx_last_o,
    output logic                           ctx_ok_o,
    output logic                           ctx_tb_crc16_o,
    output logic                           out_on_o,
    output logic        [            23:0] crc_base_o,
    output logic        [             7:0] fill_o,
    output logic        [WORD_INDEX_W-1:0] pe_word_o,
    output logic        [             7:0] pe_rem_o,
    output logic                           has_output_o,
    output logic        [WORD_INDEX_W-1:0] last_word_o,
    output logic        [             8:0] last_bits_o,
    output logic        [             4:0] lo_byte_o,
    output logic        [             5:0] hi_byte_o,
    output logic        [      ADDR_W-6:0] out_base_o,
    output logic                           words_done_o,

    // crc results and the held last beat
    input logic        cb_ok_i,
    input logic        tb_ok_i,
    input logic [23:0] tb_crc_i,
    input logic        last_valid_i,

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

  localparam int unsigned TB_BITS_W = TBS_W + 1;
  localparam int unsigned POS_W = K_W + 1;
  localparam int unsigned CB_CRC_BITS = 24;
  localparam int unsigned WORD_ADDR_W = ADDR_W - 5;

  typedef enum logic [1:0] {
    IDLE,
    LOAD,
    STREAM,
    FINISH
  } state_e;

  state_e                                     state_q;
  logic                                       run_q;
  logic                                       accept;
  logic                                       finish;

  // release context
  gdr_cpl_t                                   ctx_cpl_q;
  gdr_jid_t                                   ctx_jid_q;
  logic                                       ctx_has_slot_q;
  logic     [  OUT_SLOT_W-1:0]                ctx_slot_q;
  logic     [        ZC_W-1:0]                ctx_zc_q;
  logic     [         K_W-1:0]                ctx_kprime_q;
  logic     [        CB_W-1:0]                ctx_cb_index_q;
  logic                                       ctx_tb_crc16_q;
  logic     [      PROC_W-1:0]                ctx_proc_q;
  logic     [ WORD_ADDR_W-1:0]                ctx_out_word_q;
  logic                                       ctx_last_q;
  logic                                       ctx_multi_q;
  logic                                       ctx_ok_q;
  logic                                       ctx_live_q;
  logic                                       out_on_q;
  logic     [         K_W-1:0]                ctx_payload_q;
  logic     [   TB_BITS_W-1:0]                ctx_bits_base_q;
  logic     [            23:0]                ctx_crc_base_q;

  // transport block state per queue
  logic     [  NUM_QUEUES-1:0]                tb_live_q;
  logic     [  NUM_QUEUES-1:0][     CB_W-1:0] tb_next_q;
  logic     [  NUM_QUEUES-1:0][TB_BITS_W-1:0] tb_bits_q;
  logic     [  NUM_QUEUES-1:0][         23:0] tb_crc_q;
  logic     [     QUEUE_W-1:0]                rel_queue;
  logic                                       rel_start;
  logic                                       rel_live;

  // code block geometry
  logic     [             7:0]                fill0;
  logic     [             7:0]                fill0_q;
  logic     [       POS_W-1:0]                pe_q;
  logic     [       POS_W-1:0]                data_end_q;
  logic     [   TB_BITS_W-1:0]                next_bits_q;
  logic     [ WORD_ADDR_W-1:0]                out_base_q;
  logic     [       POS_W-4:0]                out_hi_bytes;
  logic     [       POS_W-4:0]                out_last_byte;
  logic     [WORD_INDEX_W-1:0]                pe_word_q;
  logic     [             7:0]                pe_rem_q;
  logic     [WORD_INDEX_W-1:0]                last_word_q;
  logic     [             8:0]                last_bits_q;
  logic     [             4:0]                lo_byte_q;
  logic     [             5:0]                hi_byte_q;
  logic                                       has_output_q;
  logic                                       words_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // accept and classify
  assign rel_ready_o = run_q && (state_q == IDLE);
  assign accept = rel_valid_i && rel_ready_o;
  assign rel_queue = rel_jid_i.queue;
  assign rel_start = (rel_cb_index_i == '0);
  assign rel_live = rel_start || (tb_live_q[rel_queue] && (tb_next_q[rel_queue] == rel_cb_index_i));

  always_ff @(posedge clk_i) begin
    if (accept) begin
      ctx_cpl_q <= rel_cpl_i;
      ctx_jid_q <= rel_jid_i;
      ctx_has_slot_q <= rel_has_slot_i;
      ctx_slot_q <= rel_slot_i;
      ctx_zc_q <= rel_zc_i;
      ctx_kprime_q <= rel_kprime_i;
      ctx_cb_index_q <= rel_cb_index_i;
      ctx_tb_crc16_q <= rel_tb_crc16_i;
      ctx_proc_q <= rel_harq_proc_i;
      ctx_out_word_q <= rel_out_addr_i[ADDR_W-1:5];
      ctx_last_q <= (rel_cb_index_i == rel_cb_count_i - 1'b1);
      ctx_multi_q <= (rel_cb_count_i > CB_W'(1));
      ctx_live_q <= rel_live;
      ctx_payload_q <= (rel_cb_count_i > CB_W'(1)) ? rel_kprime_i - K_W'(CB_CRC_BITS) : rel_kprime_i;
      ctx_bits_base_q <= rel_start ? '0 : tb_bits_q[rel_queue];
      ctx_crc_base_q <= rel_start ? '0 : tb_crc_q[rel_queue];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= IDLE;
      ctx_ok_q <= 1'b0;
      out_on_q <= 1'b0;
    end else begin
      case (state_q)
        IDLE: begin
          if (accept) begin
            ctx_ok_q <= (rel_cpl_i.status == ST_OK);
            out_on_q <= (rel_cpl_i.status == ST_OK) && rel_live;
            state_q  <= (rel_cpl_i.status == ST_OK) ? LOAD : FINISH;
          end
        end
        LOAD: begin
          state_q <= STREAM;
        end
        STREAM: begin
          if (words_done_q && !last_valid_i && !gather_busy_i) begin
            state_q <= FINISH;
          end
        end
        default: begin
          if (finish) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
  end

  // Geometry in two register steps. The first word reaches the checks no
  // earlier than four cycles after LOAD, so the second step is in time.
  assign fill0 = out_on_q ? ctx_bits_base_q[7:0] : '0;
  assign out_hi_bytes = (POS_W - 3)'((data_end_q + POS_W'(7)) >> 3);
  assign out_last_byte = out_hi_bytes - 1'b1;

  always_ff @(posedge clk_i) begin
    if (state_q == LOAD) begin
      fill0_q <= fill0;
      pe_q <= POS_W'(fill0) + POS_W'(ctx_payload_q);
      data_end_q <= ctx_last_q ?
          POS_W'(fill0) + POS_W'(ctx_payload_q) - (ctx_tb_crc16_q ? POS_W'(16) : POS_W'(24)) :
          (POS_W'(fill0) + POS_W'(ctx_payload_q)) & ~POS_W'(7);
      next_bits_q <= ctx_bits_base_q + TB_BITS_W'(ctx_payload_q);
      out_base_q <= ctx_out_word_q + WORD_ADDR_W'(ctx_bits_base_q[TB_BITS_W-1:8]);
    end
    pe_word_q <= WORD_INDEX_W'(pe_q[POS_W-1:8]);
    pe_rem_q <= pe_q[7:0];
    last_word_q <= WORD_INDEX_W'(out_last_byte[POS_W-4:5]);
    last_bits_q <= 9'(data_end_q - {out_last_byte[POS_W-4:5], 8'h00});
    lo_byte_q <= fill0_q[7:3];
    hi_byte_q <= 6'(out_last_byte[4:0]) + 6'd1;
    has_output_q <= out_on_q && (out_hi_bytes > (POS_W - 3)'(fill0_q[7:3]));
  end

  // carried bits of the open transport block
  assign carry_accept_o = accept;
  assign carry_capture_o = word_valid_i && out_on_q && !ctx_last_q && (word_index_i == pe_word_q);
  assign carry_write_o = finish && out_on_q && !ctx_last_q;

  assign gather_start_o = (state_q == LOAD);
  assign gather_fill_o = fill0;
  assign gather_base_o = SLOT_ADDR_W'(ctx_slot_q) * SLOT_ADDR_W'(MAX_INFO_COLS);
  assign gather_zc_o = ctx_zc_q;
  assign gather_kprime_o = ctx_kprime_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_done_q <= 1'b0;
    end else if (accept) begin
      words_done_q <= 1'b0;
    end else if (word_valid_i && word_final_i) begin
      words_done_q <= 1'b1;
    end
  end

  assign ctx_jid_o = ctx_jid_q;
  assign ctx_tag_o = ctx_cpl_q.tag;
  assign ctx_status_o = ctx_cpl_q.status;
  assign ctx_multi_o = ctx_multi_q;
  assign ctx_last_o = ctx_last_q;
  assign ctx_ok_o = ctx_ok_q;
  assign ctx_tb_crc16_o = ctx_tb_crc16_q;
  assign out_on_o = out_on_q;
  assign crc_base_o = ctx_crc_base_q;
  assign fill_o = fill0_q;
  assign pe_word_o = pe_word_q;
  assign pe_rem_o = pe_rem_q;
  assign has_output_o = has_output_q;
  assign last_word_o = last_word_q;
  assign last_bits_o = last_bits_q;
  assign lo_byte_o = lo_byte_q;
  assign hi_byte_o = hi_byte_q;
  assign out_base_o = out_base_q;
  assign words_done_o = words_done_q;

  // finish, update the queue's transport block
  assign pend_valid_o = (state_q == FINISH);
  assign finish = pend_valid_o && pend_ready_i;

  always_comb begin
    pend_cpl_o = ctx_cpl_q;
    pend_cpl_o.cb_crc_ok = cb_ok_i;
    pend_cpl_o.tb_crc_ok = tb_ok_i;
    pend_cpl_o.tb_last = ctx_last_q;
  end

  assign pend_output_o = out_on_q && has_output_q;
  assign pend_slot_valid_o = ctx_has_slot_q;
  assign pend_slot_o = ctx_slot_q;
  assign pend_tb_valid_o = ctx_live_q && (!ctx_ok_q || ctx_last_q);

  always_comb begin
    pend_tb_o.jid = ctx_jid_q;
    pend_tb_o.proc = ctx_proc_q;
    pend_tb_o.crc_ok = tb_ok_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_live_q <= '0;
      tb_next_q <= '0;
      tb_bits_q <= '0;
      tb_crc_q  <= '0;
    end else if (finish) begin
      tb_live_q[ctx_jid_q.queue] <= ctx_live_q && ctx_ok_q && !ctx_last_q;
      tb_next_q[ctx_jid_q.queue] <= ctx_cb_index_q + 1'b1;
      tb_bits_q[ctx_jid_q.queue] <= next_bits_q;
      tb_crc_q[ctx_jid_q.queue]  <= tb_crc_i;
    end
  end

  `GDR_ASSERT(words_only_streaming, word_valid_i |-> (state_q == STREAM))
  `GDR_ASSERT(
      payload_covers_tb_crc,
      (state_q == STREAM && out_on_q && ctx_last_q) |-> (32'(ctx_payload_q) >= (ctx_tb_crc16_q ? 32'd16 : 32'd24)))
  `GDR_ASSERT(multi_kprime,
              (state_q == STREAM && ctx_multi_q) |-> (32'(ctx_kprime_q) > CB_CRC_BITS))
  `GDR_ASSERT_HOLD(pend_hold, pend_valid_o, pend_ready_i, {pend_cpl_o, pend_output_o,
                                                           pend_slot_valid_o, pend_slot_o,
                                                           pend_tb_valid_o, pend_tb_o})
  `GDR_ASSERT_HOLD(rel_hold, rel_valid_i, rel_ready_o, {rel_cpl_i, rel_jid_i, rel_cb_index_i})
  `GDR_ASSERT(out_addr_aligned,
              (rel_valid_i && rel_cpl_i.status == ST_OK) |-> (rel_out_addr_i[4:0] == 5'd0))
  `GDR_ASSERT_KNOWN(pend_valid_known, pend_valid_o)

endmodule
