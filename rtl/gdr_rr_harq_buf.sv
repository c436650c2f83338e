`include "gdr_assert.svh"

module gdr_rr_harq_buf
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input  logic                                                           clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                           pf_hdr_valid_i,
    output logic                                                           pf_hdr_ready_o,
    input  gdr_harq_pf_hdr_t                                               pf_hdr_i,
    input  logic                                                           pf_data_valid_i,
    output logic                                                           pf_data_ready_o,
    input  logic             [     DATA_W-1:0]                             pf_data_i,
    input  logic                                                           geom_valid_i,
    output logic                                                           geom_ready_o,
    input  gdr_rr_pf_geom_t                                                geom_i,
    output logic             [            1:0]                             converted_o,
    input  logic                                                           b_take_i,
    input  logic                                                           b_slot_i,
    input  logic                                                           free_i,
    input  logic                                                           free_slot_i,
    input  logic                                                           b_rd_valid_i,
    input  logic             [     WORD_W-1:0]                             b_rd_word_i,
    input  logic                                                           b_rd_second_i,
    output logic             [            1:0][BLOCK_LANES-1:0][LLR_W-1:0] b_rd_data_o,
    input  logic             [            1:0]                             b_wr_valid_i,
    input  logic             [     WORD_W-1:0]                             b_wr_word_i,
    input  logic             [      COL_W-1:0]                             b_wr_col_i,
    input  logic             [            1:0][BLOCK_LANES-1:0][LLR_W-1:0] b_wr_data_i,
    output logic             [            1:0][   MAX_COLS-1:0]            col_stored_o,
    input  logic                                                           w_stream_i,
    input  logic                                                           w_rd_valid_i,
    input  logic                                                           w_slot_i,
    input  logic             [     WORD_W-1:0]                             w_rd_word_i,
    output logic             [BLOCK_LANES-1:0][      LLR_W-1:0]            w_rd_data_o
);

  localparam int unsigned NB_MAX = (LANES + BLOCK_LANES - 1) / BLOCK_LANES;
  localparam int unsigned WORDS = BUF_COLS * NB_MAX;
  localparam int unsigned BANK_DEPTH = (WORDS + SLOT_BANKS - 1) / SLOT_BANKS;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned RAM_W = BLOCK_LANES * LLR_W;
  localparam int unsigned PUSH_ROOM = GEAR_SLOTS - HARQ_WORD_LLRS;

  typedef logic [BLOCK_LANES-1:0][LLR_W-1:0] block_t;

  typedef enum logic [2:0] {
    CV_IDLE,
    CV_NEXT,
    CV_DIV,
    CV_STREAM
  } cv_state_e;

  // header and geometry queues
  logic hdr_valid;
  logic hdr_pop;
  gdr_harq_pf_hdr_t hdr;
  logic [1:0] hdr_count;
  logic [1:0] geom_count;
  logic geom_valid;
  gdr_rr_pf_geom_t geom;

  gdr_fifo #(
      .WIDTH($bits(gdr_harq_pf_hdr_t)),
      .DEPTH(2)
  ) u_hdr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(pf_hdr_valid_i),
      .push_ready_o(pf_hdr_ready_o),
      .push_data_i (pf_hdr_i),
      .pop_valid_o (hdr_valid),
      .pop_ready_i (hdr_pop),
      .pop_data_o  (hdr),
      .count_o     (hdr_count)
  );

  gdr_fifo #(
      .WIDTH($bits(gdr_rr_pf_geom_t)),
      .DEPTH(2)
  ) u_geom_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(geom_valid_i),
      .push_ready_o(geom_ready_o),
      .push_data_i (geom_i),
      .pop_valid_o (geom_valid),
      .pop_ready_i (hdr_pop),
      .pop_data_o  (geom),
      .count_o     (geom_count)
  );

  // slot rams, two banks by word parity
  logic [1:0][SLOT_BANKS-1:0] ram_rd_en;
  logic [1:0][SLOT_BANKS-1:0][BANK_AW-1:0] ram_rd_addr;
  block_t [1:0][SLOT_BANKS-1:0] ram_rd_data;
  logic [1:0][SLOT_BANKS-1:0] ram_wr_en;
  logic [1:0][SLOT_BANKS-1:0][BANK_AW-1:0] ram_wr_addr;
  block_t [1:0][SLOT_BANKS-1:0] ram_wr_data;

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    for (genvar bank = 0; bank < SLOT_BANKS; bank++) begin : g_bank
      gdr_ram_1r1w #(
          .WIDTH (RAM_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .rd_en_i  (ram_rd_en[slot][bank]),
          .rd_addr_i(ram_rd_addr[slot][bank]),
          .rd_data_o(ram_rd_data[slot][bank]),
          .wr_en_i  (ram_wr_en[slot][bank]),
          .wr_addr_i(ram_wr_addr[slot][bank]),
          .wr_data_i(ram_wr_data[slot][bank])
      );
    end
  end

  // converter state
  cv_state_e cv_state_q;
  logic cv_slot_q;
  logic [1:0] busy_q;
  logic [1:0] converted_q;
  gdr_rr_pf_geom_t cv_geom_q;
  logic [MAX_CB_PAGES-1:0] mask_q;
  logic [PAGE_W-1:0] page_q;
  logic [5:0] page_word_q;
  logic run_in_done_q;
  logic [POS_W-1:0] push_pos_q;
  gdr_rr_cursor_t cursor_q;

  logic [PAGE_W-1:0] first_page;
  logic any_page;
  logic [POS_W-1:0] page_pos;
  logic div_start;
  logic div_done;
  logic div_busy;
  logic [COL_W-1:0] div_quot;
  logic [POS_W-1:0] div_rem;

  always_comb begin
    first_page = '0;
    any_page   = 1'b0;
    for (int p = MAX_CB_PAGES - 1; p >= 0; p--) begin
      if (mask_q[p]) begin
        first_page = PAGE_W'(p);
        any_page   = 1'b1;
      end
    end
  end

  assign page_pos = (POS_W'(first_page) << 11) + (POS_W'(first_page) << 9)
                    + (POS_W'(first_page) << 7);
  assign div_start = (cv_state_q == CV_NEXT) && any_page;

  gdr_rr_divider #(
      .DIVIDEND_W(POS_W),
      .DIVISOR_W (ZC_W),
      .QUOT_W    (COL_W)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (page_pos + POS_W'({cv_geom_q.zc, 1'b0})),
      .divisor_i  (cv_geom_q.zc),
      .busy_o     (div_busy),
      .done_o     (div_done),
      .quotient_o (div_quot),
      .remainder_o(div_rem)
  );

  // gearbox from 42-value words to column blocks
  logic gear_clear;
  logic gear_push;
  logic gear_pop;
  logic [GEAR_W:0] gear_pop_count;
  logic [GEAR_W:0] gear_fill;
  logic [HARQ_WORD_LLRS-1:0][LLR_W-1:0] word_llrs;
  logic [HARQ_WORD_LLRS-1:0][LLR_W-1:0] push_llrs;
  block_t gear_out;
  logic [LANE_W:0] block_end;
  logic [LANE_W:0] block_stop;
  logic [GEAR_W:0] block_len;
  logic [GEAR_W:0] block_len_q;
  logic block_write;
  logic [POS_W:0] valid_llrs;
  // blocks past the end of the buffer are drained without a write
  logic in_buffer_q;

  assign word_llrs = pf_data_i[HARQ_WORD_LLRS*LLR_W-1:0];
  assign valid_llrs = ((POS_W + 1)'(cv_geom_q.ncb) > (POS_W + 1)'(push_pos_q))
                      ? (POS_W + 1)'(cv_geom_q.ncb) - (POS_W + 1)'(push_pos_q) : '0;

  // positions at or beyond ncb enter as zero
  always_comb begin
    for (int unsigned i = 0; i < HARQ_WORD_LLRS; i++) begin
      push_llrs[i] = ((POS_W + 1)'(i) < valid_llrs) ? word_llrs[i] : '0;
    end
  end

  assign block_end = (LANE_W + 1)'({cursor_q.lane[LANE_W-1:BLOCK_SHIFT], {BLOCK_SHIFT{1'b1}}}) + 1'b1;
  assign block_stop = (block_end < (LANE_W + 1)'(cv_geom_q.zc)) ? block_end
                                                                : (LANE_W + 1)'(cv_geom_q.zc);
  assign block_len = (GEAR_W + 1)'(block_stop - (LANE_W + 1)'(cursor_q.lane));

  // length of the block that starts at a lane
  function automatic logic [GEAR_W:0] first_len(input logic [LANE_W-1:0] lane,
                                                input logic [ZC_W-1:0] zc);
    logic [LANE_W:0] stop;
    stop = (LANE_W + 1)'({lane[LANE_W-1:BLOCK_SHIFT], {BLOCK_SHIFT{1'b1}}}) + 1'b1;
    if (stop > (LANE_W + 1)'(zc)) begin
      stop = (LANE_W + 1)'(zc);
    end
    return (GEAR_W + 1)'(stop - (LANE_W + 1)'(lane));
  endfunction

  // A word is taken when it fits after this cycle's pop. The fill after a block pop and after a
  // drain pop are both formed from registers, and the registered flag only selects one.
  logic block_room;
  logic drain_room;

  assign block_room = (gear_fill >= block_len_q) ? (32'(gear_fill - block_len_q) <= PUSH_ROOM)
                                                 : (32'(gear_fill) <= PUSH_ROOM);
  assign drain_room = (gear_fill > (GEAR_W + 1)'(BLOCK_LANES))
                      ? (32'(gear_fill) - BLOCK_LANES <= PUSH_ROOM) : 1'b1;
  assign pf_data_ready_o = (cv_state_q == CV_STREAM) && !run_in_done_q
                           && (in_buffer_q ? block_room : drain_room);
  assign gear_push = pf_data_valid_i && pf_data_ready_o;
  assign gear_clear = (cv_state_q == CV_NEXT);

  always_comb begin
    gear_pop = 1'b0;
    gear_pop_count = block_len_q;
    if (cv_state_q == CV_STREAM) begin
      if (!in_buffer_q) begin
        gear_pop = (gear_fill != '0);
        gear_pop_count = (gear_fill > (GEAR_W + 1)'(BLOCK_LANES)) ? (GEAR_W + 1)'(BLOCK_LANES)
                                                                 : gear_fill;
      end else if (gear_fill >= block_len_q) begin
        gear_pop = 1'b1;
      end else if (run_in_done_q && (gear_fill != '0)) begin
        gear_pop = 1'b1;
        gear_pop_count = gear_fill;
      end
    end
  end

  // The position of the cursor against ncb is registered as the cursor moves, because the
  // gearbox pop and the data ready both wait on it.
  function automatic logic before_ncb(input logic [COL_W-1:0] col, input logic [LANE_W:0] lane,
                                      input logic [COL_W-1:0] ncb_col,
                                      input logic [LANE_W-1:0] ncb_lane);
    return (col < ncb_col) || ((col == ncb_col) && (lane < (LANE_W + 1)'(ncb_lane)));
  endfunction

  assign block_write = gear_pop && in_buffer_q;

  gdr_rr_gearbox #(
      .IN_N (HARQ_WORD_LLRS),
      .OUT_N(BLOCK_LANES)
  ) u_gearbox (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (gear_clear),
      .push_i      (gear_push),
      .push_count_i((GEAR_W + 1)'(HARQ_WORD_LLRS)),
      .push_skip_i ('0),
      .push_data_i (push_llrs),
      .pop_i       (gear_pop),
      .pop_count_i (gear_pop_count),
      .pop_offset_i(in_buffer_q ? GEAR_W'(cursor_q.lane[BLOCK_SHIFT-1:0]) : '0),
      .pop_data_o  (gear_out),
      .fill_o      (gear_fill)
  );

  logic run_end;
  logic last_word_of_page;

  assign last_word_of_page = gear_push && (page_word_q == 6'd63);
  assign hdr_pop = (cv_state_q == CV_IDLE) && hdr_valid && geom_valid && !busy_q[cv_slot_q];
  assign run_end = (cv_state_q == CV_STREAM) && run_in_done_q
                   && ((gear_fill == '0) || (gear_pop && (gear_pop_count == gear_fill)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cv_state_q <= CV_IDLE;
      cv_slot_q <= 1'b0;
      cv_geom_q <= '0;
      mask_q <= '0;
      page_q <= '0;
      page_word_q <= '0;
      run_in_done_q <= 1'b0;
      push_pos_q <= '0;
      cursor_q <= '0;
      block_len_q <= '0;
      in_buffer_q <= 1'b0;
    end else begin
      unique case (cv_state_q)
        CV_IDLE: begin
          if (hdr_pop) begin
            cv_geom_q <= geom;
            mask_q <= hdr.written;
            cv_state_q <= CV_NEXT;
          end
        end
        CV_NEXT: begin
          if (any_page) begin
            page_q <= first_page;
            page_word_q <= '0;
            push_pos_q <= page_pos;
            run_in_done_q <= 1'b0;
            cv_state_q <= CV_DIV;
          end else begin
            cv_slot_q  <= !cv_slot_q;
            cv_state_q <= CV_IDLE;
          end
        end
        CV_DIV: begin
          if (div_done) begin
            cursor_q.col <= div_quot;
            cursor_q.lane <= LANE_W'(div_rem);
            block_len_q <= first_len(LANE_W'(div_rem), cv_geom_q.zc);
            in_buffer_q <= before_ncb(
                div_quot, (LANE_W + 1)'(LANE_W'(div_rem)), cv_geom_q.ncb_col, cv_geom_q.ncb_lane
            );
            cursor_q.word <= gdr_rr_col_word(
                div_quot, cv_geom_q.nb
            ) + WORD_W'(div_rem >> BLOCK_SHIFT);
            cv_state_q <= CV_STREAM;
          end
        end
        CV_STREAM: begin
          if (gear_push) begin
            push_pos_q  <= push_pos_q + POS_W'(HARQ_WORD_LLRS);
            page_word_q <= page_word_q + 1'b1;
            if (last_word_of_page) begin
              mask_q[page_q] <= 1'b0;
              page_q <= page_q + 1'b1;
              // a run ends at the first page that is not written
              if ((32'(page_q) + 1 >= MAX_CB_PAGES) || !mask_q[page_q+1'b1]) begin
                run_in_done_q <= 1'b1;
              end
            end
          end
          if (block_write) begin
            cursor_q.word <= cursor_q.word + 1'b1;
            if (block_stop == (LANE_W + 1)'(cv_geom_q.zc)) begin
              cursor_q.col <= cursor_q.col + 1'b1;
              cursor_q.lane <= '0;
              block_len_q <= first_len('0, cv_geom_q.zc);
              in_buffer_q <= before_ncb(
                  cursor_q.col + 1'b1, '0, cv_geom_q.ncb_col, cv_geom_q.ncb_lane
              );
            end else begin
              cursor_q.lane <= LANE_W'(block_stop);
              block_len_q <= first_len(LANE_W'(block_stop), cv_geom_q.zc);
              in_buffer_q <= before_ncb(
                  cursor_q.col, block_stop, cv_geom_q.ncb_col, cv_geom_q.ncb_lane
              );
            end
          end
          if (run_end) begin
            cv_state_q <= CV_NEXT;
          end
        end
        default: cv_state_q <= CV_IDLE;
      endcase
    end
  end

  // The converter's writes leave through a register, because the gearbox output cannot
  // reach the RAM pins in the cycle it is formed. A slot is converted one cycle after its
  // last write is issued, so phase B never reads ahead of one.
  logic cv_wr_valid_q;
  logic cv_wr_slot_q;
  logic [WORD_W-1:0] cv_wr_word_q;
  logic [COL_W-1:0] cv_wr_col_q;
  block_t cv_wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cv_wr_valid_q <= 1'b0;
      cv_wr_slot_q  <= 1'b0;
      cv_wr_word_q  <= '0;
      cv_wr_col_q   <= '0;
    end else begin
      cv_wr_valid_q <= block_write;
      if (block_write) begin
        cv_wr_slot_q <= cv_slot_q;
        cv_wr_word_q <= cursor_q.word;
        cv_wr_col_q  <= cursor_q.col;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_write) begin
      cv_wr_data_q <= gear_out;
    end
  end

  // slot ownership
  logic cv_done;

  assign cv_done = (cv_state_q == CV_NEXT) && !any_page;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      converted_q <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (hdr_pop && (cv_slot_q == 1'(s))) begin
          busy_q[s] <= 1'b1;
        end else if (free_i && (free_slot_i == 1'(s))) begin
          busy_q[s] <= 1'b0;
        end
        if (cv_done && (cv_slot_q == 1'(s))) begin
          converted_q[s] <= 1'b1;
        end else if (b_take_i && (b_slot_i == 1'(s))) begin
          converted_q[s] <= 1'b0;
        end
      end
    end
  end

  assign converted_o = converted_q;

  // stored and combined flags per word and per column
  logic [1:0][SLOT_BANKS-1:0][BANK_DEPTH-1:0] stored_q;
  logic [1:0][MAX_COLS-1:0] col_stored_q;
  logic [WORD_W-1:0] b_wr_word_next;

  assign b_wr_word_next = b_wr_word_i + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
      col_stored_q <= '0;
    end else begin
      for (int unsigned s = 0; s < 2; s++) begin
        if (hdr_pop && (cv_slot_q == 1'(s))) begin
          stored_q[s] <= '0;
          col_stored_q[s] <= '0;
        end else begin
          if (cv_wr_valid_q && (cv_wr_slot_q == 1'(s))) begin
            stored_q[s][cv_wr_word_q[0]][BANK_AW'(cv_wr_word_q>>1)] <= 1'b1;
            col_stored_q[s][cv_wr_col_q] <= 1'b1;
          end
          if (b_wr_valid_i[0] && (b_slot_i == 1'(s))) begin
            stored_q[s][b_wr_word_i[0]][BANK_AW'(b_wr_word_i>>1)] <= 1'b1;
            col_stored_q[s][b_wr_col_i] <= 1'b1;
          end
          if (b_wr_valid_i[1] && (b_slot_i == 1'(s))) begin
            stored_q[s][b_wr_word_next[0]][BANK_AW'(b_wr_word_next>>1)] <= 1'b1;
          end
        end
      end
    end
  end

  assign col_stored_o = col_stored_q;

  // ram port selection
  logic [WORD_W-1:0] b_rd_word_next;

  assign b_rd_word_next = b_rd_word_i + 1'b1;

  always_comb begin
    ram_rd_en   = '0;
    ram_rd_addr = '0;
    ram_wr_en   = '0;
    ram_wr_addr = '0;
    ram_wr_data = '0;

    if (cv_wr_valid_q) begin
      ram_wr_en[cv_wr_slot_q][cv_wr_word_q[0]]   = 1'b1;
      ram_wr_addr[cv_wr_slot_q][cv_wr_word_q[0]] = BANK_AW'(cv_wr_word_q >> 1);
      ram_wr_data[cv_wr_slot_q][cv_wr_word_q[0]] = cv_wr_data_q;
    end
    if (b_wr_valid_i[0]) begin
      ram_wr_en[b_slot_i][b_wr_word_i[0]]   = 1'b1;
      ram_wr_addr[b_slot_i][b_wr_word_i[0]] = BANK_AW'(b_wr_word_i >> 1);
      ram_wr_data[b_slot_i][b_wr_word_i[0]] = b_wr_data_i[0];
    end
    if (b_wr_valid_i[1]) begin
      ram_wr_en[b_slot_i][b_wr_word_next[0]]   = 1'b1;
      ram_wr_addr[b_slot_i][b_wr_word_next[0]] = BANK_AW'(b_wr_word_next >> 1);
      ram_wr_data[b_slot_i][b_wr_word_next[0]] = b_wr_data_i[1];
    end

    if (b_rd_valid_i) begin
      ram_rd_en[b_slot_i][b_rd_word_i[0]] = 1'b1;
      if (b_rd_second_i) begin
        ram_rd_en[b_slot_i][b_rd_word_next[0]] = 1'b1;
      end
    end
    if (w_rd_valid_i) begin
      ram_rd_en[w_slot_i][w_rd_word_i[0]] = 1'b1;
    end

    // A slot's read address follows the write-back while it streams from that slot and phase B
    // otherwise. Neither read valid reaches the address pins, and phase B never reads the slot
    // that the write-back streams.
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned bank = 0; bank < SLOT_BANKS; bank++) begin
        if (w_stream_i && (w_slot_i == 1'(s))) begin
          ram_rd_addr[s][bank] = BANK_AW'(w_rd_word_i >> 1);
        end else if (b_rd_word_i[0] == 1'(bank)) begin
          ram_rd_addr[s][bank] = BANK_AW'(b_rd_word_i >> 1);
        end else begin
          ram_rd_addr[s][bank] = BANK_AW'(b_rd_word_next >> 1);
        end
      end
    end
  end

  // read data, masked by the flags sampled with the address
  logic [1:0] b_flag_q;
  logic b_bank_q;
  logic b_slot_q;
  logic w_flag_q;
  logic w_bank_q;
  logic w_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_flag_q <= '0;
      b_bank_q <= 1'b0;
      b_slot_q <= 1'b0;
      w_flag_q <= 1'b0;
      w_bank_q <= 1'b0;
      w_slot_q <= 1'b0;
    end else begin
      if (b_rd_valid_i) begin
        b_bank_q <= b_rd_word_i[0];
        b_slot_q <= b_slot_i;
        b_flag_q[0] <= stored_q[b_slot_i][b_rd_word_i[0]][BANK_AW'(b_rd_word_i>>1)];
        b_flag_q[1] <= b_rd_second_i
                       && stored_q[b_slot_i][b_rd_word_next[0]][BANK_AW'(b_rd_word_next >> 1)];
      end
      if (w_rd_valid_i) begin
        w_bank_q <= w_rd_word_i[0];
        w_slot_q <= w_slot_i;
        w_flag_q <= stored_q[w_slot_i][w_rd_word_i[0]][BANK_AW'(w_rd_word_i>>1)];
      end
    end
  end

  assign b_rd_data_o[0] = b_flag_q[0] ? ram_rd_data[b_slot_q][b_bank_q] : '0;
  assign b_rd_data_o[1] = b_flag_q[1] ? ram_rd_data[b_slot_q][!b_bank_q] : '0;
  assign w_rd_data_o = w_flag_q ? ram_rd_data[w_slot_q][w_bank_q] : '0;

  logic unused;
  assign unused = ^{div_busy, div_rem[POS_W-1:LANE_W], pf_data_i[DATA_W-1:HARQ_WORD_LLRS*LLR_W],
                    geom.jid, cv_geom_q.jid, hdr_count, geom_count};

  `GDR_ASSERT(header_matches_job, hdr_pop |-> (hdr.jid == geom.jid))
  `GDR_ASSERT(reads_apart, (b_rd_valid_i && w_stream_i) |-> (b_slot_i != w_slot_i))
  `GDR_ASSERT(read_in_stream, w_rd_valid_i |-> w_stream_i)
  `GDR_ASSERT(writes_apart, (cv_wr_valid_q && (|b_wr_valid_i)) |-> (b_slot_i != cv_wr_slot_q))
  `GDR_ASSERT(read_after_writes, b_rd_valid_i |-> !(cv_wr_valid_q && (cv_wr_slot_q == b_slot_i)))
  `GDR_ASSERT(take_converted, b_take_i |-> converted_q[b_slot_i])
  `GDR_ASSERT(block_len_tracks, (cv_state_q == CV_STREAM) |-> (block_len_q == block_len))
  `GDR_ASSERT(in_buffer_tracks, (cv_state_q == CV_STREAM) |-> (in_buffer_q == before_ncb(
                                cursor_q.col, (LANE_W + 1)'(cursor_q.lane), cv_geom_q.ncb_col,
                                cv_geom_q.ncb_lane)))
  `GDR_ASSERT(free_busy, free_i |-> busy_q[free_slot_i])
  `GDR_ASSERT(word_in_range, block_write |-> (32'(cursor_q.word) < WORDS))
  `GDR_ASSERT_HOLD(pf_hold, pf_data_valid_i, pf_data_ready_o, pf_data_i)
  `GDR_ASSERT(
      pf_pad_zero,
      (pf_data_valid_i && pf_data_ready_o) |-> (pf_data_i[DATA_W-1:HARQ_WORD_LLRS*LLR_W] == '0))
  `GDR_ASSERT_KNOWN(pf_ready_known, pf_data_ready_o)
  `GDR_ASSERT(
      pf_ready_room,
      ((cv_state_q == CV_STREAM) && !run_in_done_q) |-> (pf_data_ready_o == ((32'(gear_fill) - (gear_pop ? 32'(gear_pop_count) : 0)) <= PUSH_ROOM)))

endmodule
