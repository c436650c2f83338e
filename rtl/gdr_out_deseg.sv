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

  localparam int unsigned TB_BITS_W = TBS_W + 1;
  localparam int unsigned POS_W = K_W + 1;
  localparam int unsigned WORD_INDEX_W = 6;
  localparam int unsigned BEAT_FIFO_DEPTH = 4;
  localparam int unsigned OUT_BEAT_W = $bits(gdr_out_beat_t);
  localparam int unsigned CB_CRC_BITS = 24;
  localparam int unsigned WORD_ADDR_W = ADDR_W - 5;
  localparam logic [23:0] CRC24A_POLY = 24'h864CFB;
  localparam logic [23:0] CRC24B_POLY = 24'h800063;
  localparam logic [15:0] CRC16_POLY = 16'h1021;

  typedef enum logic [1:0] {
    IDLE,
    LOAD,
    STREAM,
    FINISH
  } state_e;

  state_e                                                       state_q;
  logic                                                         run_q;
  logic                                                         accept;
  logic                                                         finish;

  // release context
  gdr_cpl_t                                                     ctx_cpl_q;
  gdr_jid_t                                                     ctx_jid_q;
  logic                                                         ctx_has_slot_q;
  logic          [               OUT_SLOT_W-1:0]                ctx_slot_q;
  logic          [                     ZC_W-1:0]                ctx_zc_q;
  logic          [                      K_W-1:0]                ctx_kprime_q;
  logic          [                     CB_W-1:0]                ctx_cb_index_q;
  logic                                                         ctx_tb_crc16_q;
  logic          [                   PROC_W-1:0]                ctx_proc_q;
  logic          [              WORD_ADDR_W-1:0]                ctx_out_word_q;
  logic                                                         ctx_last_q;
  logic                                                         ctx_multi_q;
  logic                                                         ctx_ok_q;
  logic                                                         ctx_live_q;
  logic                                                         out_on_q;
  logic          [                      K_W-1:0]                ctx_payload_q;
  logic          [                TB_BITS_W-1:0]                ctx_bits_base_q;
  logic          [                         23:0]                ctx_crc_base_q;

  // transport block state per queue
  logic          [               NUM_QUEUES-1:0]                tb_live_q;
  logic          [               NUM_QUEUES-1:0][     CB_W-1:0] tb_next_q;
  logic          [               NUM_QUEUES-1:0][TB_BITS_W-1:0] tb_bits_q;
  logic          [               NUM_QUEUES-1:0][         23:0] tb_crc_q;
  logic          [                  QUEUE_W-1:0]                rel_queue;
  logic                                                         rel_start;
  logic                                                         rel_live;
  logic          [                   DATA_W-1:0]                carry_rd_data;
  logic          [                   DATA_W-1:0]                carry_q;
  logic                                                         carry_write;

  // code block geometry
  logic          [                          7:0]                fill0;
  logic          [                          7:0]                fill0_q;
  logic          [                    POS_W-1:0]                pe_q;
  logic          [                    POS_W-1:0]                data_end_q;
  logic          [                TB_BITS_W-1:0]                next_bits_q;
  logic          [              WORD_ADDR_W-1:0]                out_base_q;
  logic          [                    POS_W-4:0]                out_hi_bytes;
  logic          [                    POS_W-4:0]                out_last_byte;
  logic          [             WORD_INDEX_W-1:0]                pe_word_q;
  logic          [                          7:0]                pe_rem_q;
  logic          [             WORD_INDEX_W-1:0]                last_word_q;
  logic          [                          8:0]                last_bits_q;
  logic          [                          4:0]                lo_byte_q;
  logic          [                          5:0]                hi_byte_q;
  logic                                                         has_output_q;

  // gathered words
  logic                                                         gather_start;
  logic                                                         gather_busy;
  logic                                                         word_ready;
  logic                                                         word_valid;
  logic          [                   DATA_W-1:0]                word_data;
  logic          [             WORD_INDEX_W-1:0]                word_index;
  logic                                                         word_final;
  logic                                                         words_done_q;

  // crc
  logic                                                         cb_feed;
  logic          [                   DATA_W-1:0]                cb_data;
  logic                                                         tb_feed;
  logic          [                          8:0]                tb_bits;
  logic          [                         23:0]                tba_crc;
  logic          [                         15:0]                tb16_crc;
  logic                                                         cb_zero;
  logic                                                         tba_zero;
  logic                                                         tb16_zero;
  logic                                                         tb_ok;
  logic                                                         cb_ok;

  // beats
  logic                                                         beat_valid;
  logic                                                         beat_is_last;
  gdr_out_beat_t                                                beat;
  logic          [                   DATA_W-1:0]                beat_bits;
  logic          [                   STRB_W-1:0]                beat_keep;
  logic          [                          5:0]                beat_lo;
  logic          [                          5:0]                beat_hi;
  logic                                                         fifo_push;
  logic                                                         fifo_push_ready;
  logic                                                         fifo_valid;
  logic                                                         fifo_pop;
  gdr_out_beat_t                                                fifo_beat;
  logic          [$clog2(BEAT_FIFO_DEPTH+1)-1:0]                fifo_count;
  logic                                                         last_valid_q;
  gdr_out_beat_t                                                last_beat_q;
  logic                                                         last_sel;

  function automatic logic [DATA_W-1:0] low_bits(input logic [8:0] count);
    logic [DATA_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      mask[bit_index] = (32'(bit_index) < 32'(count));
    end
    return mask;
  endfunction

  // first transport-block bit of a byte is its most significant bit
  function automatic logic [DATA_W-1:0] msb_first(input logic [DATA_W-1:0] bits);
    logic [DATA_W-1:0] bytes;
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        bytes[8*byte_index+7-bit_index] = bits[8*byte_index+bit_index];
      end
    end
    return bytes;
  endfunction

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
          if (words_done_q && !last_valid_q && !gather_busy) begin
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

  // carried bits of the open transport block, one word per queue
  assign carry_write = finish && out_on_q && !ctx_last_q;

  gdr_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(NUM_QUEUES)
  ) u_carry_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (accept),
      .rd_addr_i(rel_queue),
      .rd_data_o(carry_rd_data),
      .wr_en_i  (carry_write),
      .wr_addr_i(ctx_jid_q.queue),
      .wr_data_i(carry_q)
  );

  assign gather_start = (state_q == LOAD);
  assign word_ready   = (32'(fifo_count) + 32'(word_valid)) < BEAT_FIFO_DEPTH;

  gdr_out_gather #(
      .LANES      (LANES),
      .SLOT_ADDR_W(SLOT_ADDR_W)
  ) u_gather (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (gather_start),
      .fill_i        (fill0),
      .carry_i       (carry_rd_data),
      .base_i        (SLOT_ADDR_W'(ctx_slot_q) * SLOT_ADDR_W'(MAX_INFO_COLS)),
      .zc_i          (ctx_zc_q),
      .kprime_i      (ctx_kprime_q),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_done_q <= 1'b0;
    end else if (accept) begin
      words_done_q <= 1'b0;
    end else if (word_valid && word_final) begin
      words_done_q <= 1'b1;
    end
  end

  // Code-block crc over the K' bits. Carried bits of earlier blocks are
  // cleared, which is harmless because leading zeros leave a zero-initial crc
  // unchanged.
  assign cb_feed = word_valid && ctx_multi_q;
  assign cb_data = (word_index == '0) ? (word_data & ~low_bits({1'b0, fill0_q})) : word_data;

  // Transport-block crc over whole words of the payload. The partial word at
  // the payload end waits in the carry, except after the last block, where a
  // zero pad does not change the pass result.
  assign tb_feed = word_valid && out_on_q &&
      ((word_index < pe_word_q) || (ctx_last_q && (word_index == pe_word_q) && (pe_rem_q != '0)));
  assign tb_bits = (word_index == pe_word_q) ? {1'b0, pe_rem_q} : 9'd256;

  gdr_crc #(
      .CRC_W(24),
      .POLY (CRC24B_POLY)
  ) u_cb_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (gather_start),
      .init_i ('0),
      .valid_i(cb_feed),
      .data_i (cb_data),
      .bits_i (9'd256),
      // only the pass flag of a code block is reported
      /* verilator lint_off PINCONNECTEMPTY */
      .crc_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .zero_o (cb_zero)
  );

  gdr_crc #(
      .CRC_W(24),
      .POLY (CRC24A_POLY)
  ) u_tb_crc24a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (gather_start),
      .init_i (ctx_crc_base_q),
      .valid_i(tb_feed),
      .data_i (word_data),
      .bits_i (tb_bits),
      .crc_o  (tba_crc),
      .zero_o (tba_zero)
  );

  gdr_crc #(
      .CRC_W(16),
      .POLY (CRC16_POLY)
  ) u_tb_crc16 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (gather_start),
      .init_i (ctx_crc_base_q[15:0]),
      .valid_i(tb_feed),
      .data_i (word_data),
      .bits_i (tb_bits),
      .crc_o  (tb16_crc),
      .zero_o (tb16_zero)
  );

  assign tb_ok = out_on_q && ctx_last_q && (ctx_tb_crc16_q ? tb16_zero : tba_zero);
  assign cb_ok = ctx_ok_q && (ctx_multi_q ? cb_zero : tb_ok);

  always_ff @(posedge clk_i) begin
    if (word_valid && out_on_q && !ctx_last_q && (word_index == pe_word_q)) begin
      carry_q <= word_data;
    end else if (accept) begin
      carry_q <= '0;
    end
  end

  // output beats, 32-byte aligned in the transport block
  assign beat_valid = word_valid && has_output_q && (word_index <= last_word_q);
  assign beat_is_last = (word_index == last_word_q);
  assign beat_lo = (word_index == '0) ? {1'b0, lo_byte_q} : 6'd0;
  assign beat_hi = beat_is_last ? hi_byte_q : 6'd32;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      beat_keep[byte_index] = (6'(byte_index) >= beat_lo) && (6'(byte_index) < beat_hi);
    end
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      beat_bits[bit_index] = word_data[bit_index] && beat_keep[bit_index/8];
    end
    if (beat_is_last) begin
      beat_bits = beat_bits & low_bits(last_bits_q);
    end
  end

  always_comb begin
    beat = '0;
    beat.data = msb_first(beat_bits);
    beat.keep = beat_keep;
    beat.addr = {out_base_q + WORD_ADDR_W'(word_index), 5'b00000};
    beat.jid = ctx_jid_q;
    beat.tag = ctx_cpl_q.tag;
    beat.status = ctx_cpl_q.status;
    beat.chunk_last = beat_is_last;
    beat.tb_last = beat_is_last && ctx_last_q;
  end

  assign fifo_push = beat_valid && !beat_is_last;

  gdr_fifo #(
      .WIDTH(OUT_BEAT_W),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(fifo_push),
      .push_ready_o(fifo_push_ready),
      .push_data_i (beat),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_beat),
      .count_o     (fifo_count)
  );

  // the chunk's last beat waits for the crc results it carries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else if (beat_valid && beat_is_last) begin
      last_valid_q <= 1'b1;
    end else if (last_sel && out_ready_i) begin
      last_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid && beat_is_last) begin
      last_beat_q <= beat;
    end
  end

  assign last_sel = !fifo_valid && last_valid_q && words_done_q;
  assign fifo_pop = fifo_valid && out_ready_i;
  assign out_valid_o = fifo_valid || last_sel;

  always_comb begin
    out_o = fifo_beat;
    if (!fifo_valid) begin
      out_o = last_beat_q;
      out_o.cb_crc_ok = cb_ok;
      out_o.tb_crc_ok = tb_ok;
    end
  end

  // finish, update the queue's transport block
  assign pend_valid_o = (state_q == FINISH);
  assign finish = pend_valid_o && pend_ready_i;

  always_comb begin
    pend_cpl_o = ctx_cpl_q;
    pend_cpl_o.cb_crc_ok = cb_ok;
    pend_cpl_o.tb_crc_ok = tb_ok;
    pend_cpl_o.tb_last = ctx_last_q;
  end

  assign pend_output_o = out_on_q && has_output_q;
  assign pend_slot_valid_o = ctx_has_slot_q;
  assign pend_slot_o = ctx_slot_q;
  assign pend_tb_valid_o = ctx_live_q && (!ctx_ok_q || ctx_last_q);

  always_comb begin
    pend_tb_o.jid = ctx_jid_q;
    pend_tb_o.proc = ctx_proc_q;
    pend_tb_o.crc_ok = tb_ok;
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
      tb_crc_q[ctx_jid_q.queue]  <= ctx_tb_crc16_q ? {8'h00, tb16_crc} : tba_crc;
    end
  end

  `GDR_ASSERT(beat_fifo_room, fifo_push |-> fifo_push_ready)
  `GDR_ASSERT(single_last_beat, (beat_valid && beat_is_last) |-> !last_valid_q)
  `GDR_ASSERT(words_only_streaming, word_valid |-> (state_q == STREAM))
  `GDR_ASSERT(
      payload_covers_tb_crc,
      (state_q == STREAM && out_on_q && ctx_last_q) |-> (32'(ctx_payload_q) >= (ctx_tb_crc16_q ? 32'd16 : 32'd24)))
  `GDR_ASSERT(multi_kprime,
              (state_q == STREAM && ctx_multi_q) |-> (32'(ctx_kprime_q) > CB_CRC_BITS))
  `GDR_ASSERT_HOLD(out_hold, out_valid_o, out_ready_i, out_o)
  `GDR_ASSERT_HOLD(pend_hold, pend_valid_o, pend_ready_i, {pend_cpl_o, pend_output_o,
                                                           pend_slot_valid_o, pend_slot_o,
                                                           pend_tb_valid_o, pend_tb_o})
  `GDR_ASSERT_HOLD(rel_hold, rel_valid_i, rel_ready_o, {rel_cpl_i, rel_jid_i, rel_cb_index_i})
  `GDR_ASSERT(out_addr_aligned,
              (rel_valid_i && rel_cpl_i.status == ST_OK) |-> (rel_out_addr_i[4:0] == 5'd0))
  `GDR_ASSERT(keep_nonzero, out_valid_o |-> (out_o.keep != '0))
  `GDR_ASSERT_KNOWN(out_valid_known, out_valid_o)
  `GDR_ASSERT_KNOWN(pend_valid_known, pend_valid_o)

endmodule
