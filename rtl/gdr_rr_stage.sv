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
  localparam int unsigned WORDS = BUF_COLS * NB_MAX;
  localparam int unsigned BANK_DEPTH = (WORDS + STAGE_BANKS - 1) / STAGE_BANKS;
  localparam int unsigned BANK_AW = $clog2(BANK_DEPTH);
  localparam int unsigned RAM_W = BLOCK_LANES * ACC_W;

  typedef logic [BLOCK_LANES-1:0][ACC_W-1:0] acc_word_t;

  // written bit per word and per column, cleared in one cycle at job start
  logic [1:0][STAGE_BANKS-1:0][BANK_DEPTH-1:0] written_q;
  logic [1:0][MAX_COLS-1:0] col_written_q;

  // ram ports per half and bank
  logic [1:0][STAGE_BANKS-1:0] ram_rd_en;
  logic [1:0][STAGE_BANKS-1:0][BANK_AW-1:0] ram_rd_addr;
  acc_word_t [1:0][STAGE_BANKS-1:0] ram_rd_data;
  logic [1:0][STAGE_BANKS-1:0] ram_wr_en;
  logic [STAGE_BANKS-1:0][BANK_AW-1:0] ram_wr_addr;
  acc_word_t [STAGE_BANKS-1:0] ram_wr_data;

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar bank = 0; bank < STAGE_BANKS; bank++) begin : g_bank
      gdr_ram_1r1w #(
          .WIDTH (RAM_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .rd_en_i  (ram_rd_en[half][bank]),
          .rd_addr_i(ram_rd_addr[half][bank]),
          .rd_data_o(ram_rd_data[half][bank]),
          .wr_en_i  (ram_wr_en[half][bank]),
          .wr_addr_i(ram_wr_addr[bank]),
          .wr_data_i(ram_wr_data[bank])
      );
    end
  end

  // read-modify-write pipeline: read, accumulate, write
  logic [STAGE_BANKS-1:0] s_valid_q;
  logic [STAGE_BANKS-1:0][BANK_AW-1:0] s_addr_q;
  logic [STAGE_BANKS-1:0][COL_W-1:0] s_col_q;
  logic [STAGE_BANKS-1:0][BLOCK_LANES-1:0][LLR_W-1:0] s_data_q;
  logic s_half_q;
  logic [STAGE_BANKS-1:0] w_valid_q;
  logic [STAGE_BANKS-1:0][BANK_AW-1:0] w_addr_q;
  acc_word_t [STAGE_BANKS-1:0] w_data_q;
  logic w_half_q;
  logic [STAGE_BANKS-1:0] w2_valid_q;
  logic [STAGE_BANKS-1:0][BANK_AW-1:0] w2_addr_q;
  acc_word_t [STAGE_BANKS-1:0] w2_data_q;
  logic w2_half_q;
  acc_word_t [STAGE_BANKS-1:0] sum;

  always_comb begin
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      acc_word_t old;
      // the two writes still in flight are newer than the ram contents
      if (w_valid_q[b] && (w_addr_q[b] == s_addr_q[b]) && (w_half_q == s_half_q)) begin
        old = w_data_q[b];
      end else if (w2_valid_q[b] && (w2_addr_q[b] == s_addr_q[b]) && (w2_half_q == s_half_q)) begin
        old = w2_data_q[b];
      end else if (written_q[s_half_q][b][s_addr_q[b]]) begin
        old = ram_rd_data[s_half_q][b];
      end else begin
        old = '0;
      end
      for (int unsigned x = 0; x < BLOCK_LANES; x++) begin
        sum[b][x] = old[x] + {{(ACC_W - LLR_W) {s_data_q[b][x][LLR_W-1]}}, s_data_q[b][x]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= '0;
      s_addr_q <= '0;
      s_col_q <= '0;
      s_half_q <= 1'b0;
      w_valid_q <= '0;
      w_addr_q <= '0;
      w_half_q <= 1'b0;
      w2_valid_q <= '0;
      w2_addr_q <= '0;
      w2_half_q <= 1'b0;
    end else begin
      s_valid_q <= op_valid_i;
      for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
        s_addr_q[b] <= BANK_AW'(op_addr_i[b]);
      end
      s_col_q <= op_col_i;
      s_half_q <= a_half_i;
      w_valid_q <= s_valid_q;
      w_addr_q <= s_addr_q;
      w_half_q <= s_half_q;
      w2_valid_q <= w_valid_q;
      w2_addr_q <= w_addr_q;
      w2_half_q <= w_half_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s_data_q  <= op_data_i;
    w_data_q  <= sum;
    w2_data_q <= w_data_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      col_written_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (clear_i[h]) begin
          written_q[h] <= '0;
          col_written_q[h] <= '0;
        end else begin
          for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
            if (s_valid_q[b] && (s_half_q == 1'(h))) begin
              written_q[h][b][s_addr_q[b]] <= 1'b1;
              col_written_q[h][s_col_q[b]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // phase b reads two consecutive words, which sit in different banks
  logic [WORD_W-1:0] b_word_next;
  logic [1:0] b_bank_q;
  logic [1:0] b_written_q;
  logic b_half_q;

  assign b_word_next = b_word_i + 1'b1;

  always_comb begin
    ram_rd_en   = '0;
    ram_rd_addr = '0;
    ram_wr_en   = '0;
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      ram_rd_en[a_half_i][b] = op_valid_i[b];
      ram_rd_addr[a_half_i][b] = BANK_AW'(op_addr_i[b]);
      ram_wr_en[w_half_q][b] = w_valid_q[b];
      ram_wr_addr[b] = w_addr_q[b];
      ram_wr_data[b] = w_data_q[b];
    end
    if (b_rd_valid_i) begin
      ram_rd_en[b_half_i][b_word_i[1:0]]   = 1'b1;
      ram_rd_addr[b_half_i][b_word_i[1:0]] = BANK_AW'(b_word_i >> 2);
      if (b_second_i) begin
        ram_rd_en[b_half_i][b_word_next[1:0]]   = 1'b1;
        ram_rd_addr[b_half_i][b_word_next[1:0]] = BANK_AW'(b_word_next >> 2);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_bank_q <= '0;
      b_written_q <= '0;
      b_half_q <= 1'b0;
    end else if (b_rd_valid_i) begin
      b_bank_q <= b_word_i[1:0];
      b_half_q <= b_half_i;
      b_written_q[0] <= written_q[b_half_i][b_word_i[1:0]][BANK_AW'(b_word_i>>2)];
      b_written_q[1] <= b_second_i
                        && written_q[b_half_i][b_word_next[1:0]][BANK_AW'(b_word_next >> 2)];
    end
  end

  assign b_data_o[0] = b_written_q[0] ? ram_rd_data[b_half_q][b_bank_q] : '0;
  assign b_data_o[1] = b_written_q[1] ? ram_rd_data[b_half_q][b_bank_q+1'b1] : '0;
  assign col_written_o = col_written_q;
  assign a_idle_o = !(|op_valid_i) && !(|s_valid_q) && !(|w_valid_q);

  `GDR_ASSERT(halves_apart, (b_rd_valid_i && (|op_valid_i)) |-> (b_half_i != a_half_i))
  `GDR_ASSERT(no_write_into_read_half, (b_rd_valid_i && (|w_valid_q)) |-> (b_half_i != w_half_q))
  `GDR_ASSERT(clear_when_idle, (|clear_i) |-> !(|s_valid_q) && !(|w_valid_q))
  `GDR_ASSERT(word_in_range, b_rd_valid_i |-> (32'(b_word_i) + 32'(b_second_i) < WORDS))
  `GDR_ASSERT_KNOWN(op_valid_known, op_valid_i)

endmodule
