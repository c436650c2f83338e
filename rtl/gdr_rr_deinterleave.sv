`include "gdr_assert.svh"

module gdr_rr_deinterleave
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
(
    input  logic                            clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            start_i,
    input  logic [          3:0]            qm_i,
    input  logic [      E_W-1:0]            symbols_i,
    input  logic                            beat_valid_i,
    output logic                            beat_ready_o,
    input  logic [   BEAT_W-1:0]            beat_data_i,
    input  logic                            beat_last_i,
    output logic                            seg_valid_o,
    input  logic                            seg_ready_i,
    output logic [    ROW_W-1:0]            seg_row_o,
    output logic [SEG_CNT_W-1:0]            seg_count_o,
    output logic                            seg_last_o,
    output logic [BEAT_LLRS-1:0][LLR_W-1:0] seg_data_o
);

  localparam int unsigned SEG_SYMBOLS = BEAT_LLRS;
  localparam int unsigned QM_CASES = 5;
  localparam int unsigned QM_VALUES[QM_CASES] = '{1, 2, 4, 6, 8};

  // transpose buffers, filled by beats and drained by row segments
  logic [ROWS_MAX-1:0][SEG_SYMBOLS-1:0][LLR_W-1:0] buffer_q[2];
  logic [1:0] full_q;
  logic [1:0][SEG_CNT_W-1:0] count_q;
  logic [1:0] last_q;

  logic active_q;
  logic [3:0] qm_q;
  logic fill_sel_q;
  logic [ROW_W-1:0] fill_beat_q;
  logic [E_W-1:0] symbols_left_q;
  logic emit_sel_q;
  logic [ROW_W-1:0] emit_row_q;

  logic beat_take;
  logic group_done;
  logic seg_take;
  logic [SEG_CNT_W-1:0] group_symbols;
  logic last_group;
  logic [BEAT_LLRS-1:0][LLR_W-1:0] beat_llrs;

  assign beat_llrs = beat_data_i;
  assign beat_ready_o = active_q && !full_q[fill_sel_q];
  assign beat_take = beat_valid_i && beat_ready_o;
  assign last_group = (symbols_left_q <= E_W'(SEG_SYMBOLS));
  assign group_symbols = last_group ? SEG_CNT_W'(symbols_left_q) : SEG_CNT_W'(SEG_SYMBOLS);
  assign group_done = beat_take && ((fill_beat_q == ROW_W'(qm_q - 1'b1)) || beat_last_i);

  // lane map: llr g of a group of qm beats is symbol g / qm of row g mod qm
  function automatic logic [7:0] source_index(input int unsigned qm, input int unsigned row,
                                              input int unsigned symbol);
    return 8'(symbol * qm + row);
  endfunction

  logic [ROWS_MAX-1:0][SEG_SYMBOLS-1:0] cell_hit;
  logic [ROWS_MAX-1:0][SEG_SYMBOLS-1:0][LLR_W-1:0] cell_value;

  for (genvar row = 0; row < ROWS_MAX; row++) begin : g_row
    for (genvar symbol = 0; symbol < SEG_SYMBOLS; symbol++) begin : g_symbol
      always_comb begin
        cell_hit[row][symbol]   = 1'b0;
        cell_value[row][symbol] = '0;
        for (int unsigned c = 0; c < QM_CASES; c++) begin
          if ((32'(qm_q) == QM_VALUES[c]) && (row < QM_VALUES[c])) begin
            cell_hit[row][symbol] = (fill_beat_q ==
                                     ROW_W'(source_index(QM_VALUES[c], row, symbol) >> 5));
            cell_value[row][symbol] = beat_llrs[source_index(QM_VALUES[c], row, symbol)&8'd31];
          end
        end
      end
    end
  end

  // storage is not reset: a cell is read only after a beat wrote it
  always_ff @(posedge clk_i) begin
    for (int unsigned row = 0; row < ROWS_MAX; row++) begin
      for (int unsigned symbol = 0; symbol < SEG_SYMBOLS; symbol++) begin
        if (beat_take && cell_hit[row][symbol]) begin
          buffer_q[fill_sel_q][row][symbol] <= cell_value[row][symbol];
        end
      end
    end
  end

  assign seg_valid_o = full_q[emit_sel_q];
  assign seg_take = seg_valid_o && seg_ready_i;
  assign seg_row_o = emit_row_q;
  assign seg_count_o = count_q[emit_sel_q];
  assign seg_last_o = last_q[emit_sel_q] && (emit_row_q == ROW_W'(qm_q - 1'b1));
  assign seg_data_o = buffer_q[emit_sel_q][emit_row_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      qm_q <= 4'd1;
      fill_sel_q <= 1'b0;
      fill_beat_q <= '0;
      symbols_left_q <= '0;
      emit_sel_q <= 1'b0;
      emit_row_q <= '0;
      full_q <= '0;
      count_q <= '0;
      last_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        qm_q <= qm_i;
        fill_beat_q <= '0;
        symbols_left_q <= symbols_i;
      end else if (beat_take) begin
        fill_beat_q <= group_done ? '0 : fill_beat_q + 1'b1;
        if (group_done) begin
          symbols_left_q <= last_group ? '0 : symbols_left_q - E_W'(SEG_SYMBOLS);
          fill_sel_q <= !fill_sel_q;
          count_q[fill_sel_q] <= group_symbols;
          last_q[fill_sel_q] <= last_group;
          if (last_group) begin
            active_q <= 1'b0;
          end
        end
      end

      if (seg_take) begin
        emit_row_q <= (emit_row_q == ROW_W'(qm_q - 1'b1)) ? '0 : emit_row_q + 1'b1;
        if (emit_row_q == ROW_W'(qm_q - 1'b1)) begin
          emit_sel_q <= !emit_sel_q;
        end
      end

      for (int unsigned b = 0; b < 2; b++) begin
        if (group_done && (fill_sel_q == 1'(b))) begin
          full_q[b] <= 1'b1;
        end else if (seg_take && (emit_sel_q == 1'(b)) && (emit_row_q == ROW_W'(qm_q - 1'b1))) begin
          full_q[b] <= 1'b0;
        end
      end
    end
  end

  `GDR_ASSERT(start_when_idle, start_i |-> !active_q && (full_q == '0))
  `GDR_ASSERT(last_beat_matches, group_done |-> (beat_last_i == last_group))
  `GDR_ASSERT_HOLD(seg_hold, seg_valid_o, seg_ready_i, {seg_row_o, seg_count_o, seg_last_o,
                                                        seg_data_o})
  `GDR_ASSERT_KNOWN(seg_valid_known, seg_valid_o)
  `GDR_ASSERT_KNOWN(beat_ready_known, beat_ready_o)

endmodule
