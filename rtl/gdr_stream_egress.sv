`include "gdr_assert.svh"

module gdr_stream_egress
  import gdr_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // beats from the output packer, laid out as in the transport block
    input  logic          out_valid_i,
    output logic          out_ready_o,
    input  gdr_out_beat_t out_i,
    output logic          out_done_valid_o,
    output logic          out_done_error_o,

    output logic [     DATA_W-1:0] m_axis_tdata_o,
    output logic [     STRB_W-1:0] m_axis_tkeep_o,
    output logic [OUT_TUSER_W-1:0] m_axis_tuser_o,
    output logic                   m_axis_tlast_o,
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i
);

  localparam int unsigned BYTE_W = $clog2(STRB_W);
  localparam int unsigned COUNT_W = BYTE_W + 1;
  localparam int unsigned STREAM_FIFO_DEPTH = 2;

  typedef struct packed {
    logic [DATA_W-1:0]      data;
    logic [STRB_W-1:0]      keep;
    logic [OUT_TUSER_W-1:0] user;
    logic                   last;
  } stream_beat_t;

  logic                           run_q;
  logic                           in_fire;
  logic                           can_emit;
  logic                           first_q;
  logic         [     BYTE_W-1:0] shift_q;
  logic         [     BYTE_W-1:0] shift;
  logic         [     BYTE_W-1:0] in_lo;
  logic         [    COUNT_W-1:0] in_hi;
  logic         [    COUNT_W-1:0] in_bytes;
  logic         [     DATA_W-1:0] in_down;
  logic         [     DATA_W-1:0] in_up;
  logic         [     DATA_W-1:0] held_data_q;
  logic         [    COUNT_W-1:0] held_bytes_q;
  logic                           flush_q;
  logic         [OUT_TUSER_W-1:0] flush_user_q;
  logic                           flush_last_q;
  logic         [OUT_TUSER_W-1:0] user_body;
  logic         [OUT_TUSER_W-1:0] user_end;

  logic                           emit_valid_q;
  stream_beat_t                   emit_q;
  logic                           fifo_push_ready;
  stream_beat_t                   fifo_head;
  logic                           fifo_valid;
  logic                           fifo_pop;
  logic                           done_q;

  function automatic logic [STRB_W-1:0] low_bytes(input logic [COUNT_W-1:0] count);
    logic [STRB_W-1:0] mask;
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      mask[byte_index] = (COUNT_W'(byte_index) < count);
    end
    return mask;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // keep is contiguous: from the chunk's start byte on the first beat, from
  // byte 0 on the others
  always_comb begin
    in_lo = '0;
    in_hi = '0;
    for (int byte_index = STRB_W - 1; byte_index >= 0; byte_index--) begin
      if (out_i.keep[byte_index]) begin
        in_lo = BYTE_W'(byte_index);
      end
    end
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      if (out_i.keep[byte_index]) begin
        in_hi = COUNT_W'(byte_index + 1);
      end
    end
  end

  // every beat of a chunk moves down by the chunk's start byte
  assign shift = first_q ? in_lo : shift_q;
  assign in_bytes = in_hi - COUNT_W'(shift);
  assign in_down = out_i.data >> {shift, 3'b000};
  assign in_up = out_i.data << {COUNT_W'(STRB_W) - COUNT_W'(shift), 3'b000};

  always_comb begin
    user_body = '0;
    user_body[OUT_TUSER_TAG_LSB+:TAG_W] = out_i.tag;
    user_body[OUT_TUSER_QUEUE_LSB+:QUEUE_W] = out_i.jid.queue;
    user_body[OUT_TUSER_STATUS_LSB+:5] = out_i.status;
    user_end = user_body;
    user_end[OUT_TUSER_CB_CRC] = out_i.cb_crc_ok;
    user_end[OUT_TUSER_TB_CRC] = out_i.tb_crc_ok;
    user_end[OUT_TUSER_CHUNK_LAST] = 1'b1;
  end

  assign can_emit = !emit_valid_q || fifo_push_ready;
  assign out_ready_o = run_q && can_emit && !flush_q;
  assign in_fire = out_valid_i && out_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      shift_q <= '0;
      held_bytes_q <= '0;
      flush_q <= 1'b0;
      emit_valid_q <= 1'b0;
    end else begin
      if (emit_valid_q && fifo_push_ready) begin
        emit_valid_q <= 1'b0;
      end

      if (flush_q && can_emit) begin
        // the chunk's tail bytes, held from its last input beat
        emit_valid_q <= 1'b1;
        flush_q <= 1'b0;
      end else if (in_fire) begin
        first_q <= out_i.chunk_last;
        if (first_q) begin
          shift_q <= in_lo;
        end
        if (shift == '0) begin
          emit_valid_q <= 1'b1;
        end else if (first_q) begin
          held_bytes_q <= in_bytes;
          flush_q <= out_i.chunk_last;
        end else begin
          emit_valid_q <= 1'b1;
          held_bytes_q <= in_bytes;
          flush_q <= out_i.chunk_last && (in_hi > COUNT_W'(shift));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush_q && can_emit) begin
      emit_q.data <= held_data_q;
      emit_q.keep <= low_bytes(held_bytes_q);
      emit_q.user <= flush_user_q;
      emit_q.last <= flush_last_q;
    end else if (in_fire) begin
      if (shift == '0) begin
        emit_q.data <= out_i.data;
        emit_q.keep <= out_i.keep;
        emit_q.user <= out_i.chunk_last ? user_end : user_body;
        emit_q.last <= out_i.tb_last;
      end else if (!first_q) begin
        // the held bytes, then the low bytes of this beat
        emit_q.data <= held_data_q | in_up;
        if (in_hi > COUNT_W'(shift)) begin
          emit_q.keep <= '1;
          emit_q.user <= user_body;
          emit_q.last <= 1'b0;
        end else begin
          emit_q.keep <= low_bytes(held_bytes_q + in_hi);
          emit_q.user <= out_i.chunk_last ? user_end : user_body;
          emit_q.last <= out_i.tb_last;
        end
      end
      held_data_q  <= in_down;
      flush_user_q <= user_end;
      flush_last_q <= out_i.tb_last;
    end
  end

  // two-entry buffer, so tready reaches no input-side logic
  gdr_fifo #(
      .WIDTH($bits(stream_beat_t)),
      .DEPTH(STREAM_FIFO_DEPTH)
  ) u_stream_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(emit_valid_q),
      .push_ready_o(fifo_push_ready),
      .push_data_i (emit_q),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fifo_pop = fifo_valid && m_axis_tready_i;
  assign m_axis_tvalid_o = fifo_valid;
  assign m_axis_tdata_o = fifo_head.data;
  assign m_axis_tkeep_o = fifo_head.keep;
  assign m_axis_tuser_o = fifo_head.user;
  assign m_axis_tlast_o = fifo_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= fifo_pop && fifo_head.user[OUT_TUSER_CHUNK_LAST];
    end
  end

  // a stream has no write response, so every chunk is acknowledged clean
  assign out_done_valid_o = done_q;
  assign out_done_error_o = 1'b0;

  // address, slot and crc bits of body beats are not carried on the stream
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{out_i.addr, out_i.jid.slot};
  /* verilator lint_on UNUSEDSIGNAL */

  `GDR_ASSERT(keep_present, out_valid_i |-> (out_i.keep != '0))
  `GDR_ASSERT(body_keep_from_zero, (out_valid_i && !first_q) |-> out_i.keep[0])
  `GDR_ASSERT(body_keep_full, (out_valid_i && !out_i.chunk_last) |-> out_i.keep[STRB_W-1])
  `GDR_ASSERT(tb_last_ends_chunk, (out_valid_i && out_i.tb_last) |-> out_i.chunk_last)
  `GDR_ASSERT(emit_room, (emit_valid_q && !fifo_push_ready) |=> emit_valid_q)
  `GDR_ASSERT_HOLD(in_hold, out_valid_i, out_ready_o, out_i)
  `GDR_ASSERT_HOLD(axis_hold, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tkeep_o,
                                                                 m_axis_tuser_o, m_axis_tlast_o})
  `GDR_ASSERT(axis_keep_low, m_axis_tvalid_o |-> m_axis_tkeep_o[0])
  `GDR_ASSERT_KNOWN(tvalid_known, m_axis_tvalid_o)

endmodule
