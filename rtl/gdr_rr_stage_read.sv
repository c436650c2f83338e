`include "gdr_assert.svh"

module gdr_rr_stage_read
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
#(
    parameter  int unsigned LANES      = 384,
    localparam int unsigned NB_MAX     = (LANES + BLOCK_LANES - 1) / BLOCK_LANES,
    localparam int unsigned BANK_DEPTH = (BUF_COLS * NB_MAX + STAGE_BANKS - 1) / STAGE_BANKS,
    localparam int unsigned BANK_AW    = $clog2(BANK_DEPTH)
) (
    input  logic                                                 clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [            1:0]                               clear_i,
    input  logic                                                 a_half_i,
    input  logic [STAGE_BANKS-1:0]                               op_valid_i,
    input  logic [STAGE_BANKS-1:0][     WORD_W-3:0]              op_addr_i,
    input  logic [STAGE_BANKS-1:0][      COL_W-1:0]              op_col_i,
    input  logic                                                 b_rd_valid_i,
    input  logic                                                 b_half_i,
    input  logic [     WORD_W-1:0]                               b_word_i,
    input  logic                                                 b_second_i,
    output logic [STAGE_BANKS-1:0][            1:0]              rd_en_o,
    output logic [STAGE_BANKS-1:0][            1:0][BANK_AW-1:0] rd_addr_o,
    input  logic [STAGE_BANKS-1:0][            1:0]              rd_written_i,
    output logic                                                 rd_half_o,
    input  logic [STAGE_BANKS-1:0][BLOCK_LANES-1:0][  ACC_W-1:0] rd_data_i,
    output logic [            1:0][BLOCK_LANES-1:0][  ACC_W-1:0] b_data_o,
    output logic [            1:0][   MAX_COLS-1:0]              col_written_o
);

  // the column flags keep their own copy of the banks' first stage, so they need no port from them
  logic [STAGE_BANKS-1:0] s_valid_q;
  logic [STAGE_BANKS-1:0][COL_W-1:0] s_col_q;
  logic s_half_q;

  // written bit per column, cleared in one cycle at job start
  logic [1:0][MAX_COLS-1:0] col_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q <= '0;
      s_col_q   <= '0;
      s_half_q  <= 1'b0;
    end else begin
      s_valid_q <= op_valid_i;
      s_col_q   <= op_col_i;
      s_half_q  <= a_half_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_written_q <= '0;
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (clear_i[h]) begin
          col_written_q[h] <= '0;
        end else begin
          for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
            if (s_valid_q[b] && (s_half_q == 1'(h))) begin
              col_written_q[h][s_col_q[b]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ram read ports per half and bank
  logic [1:0][STAGE_BANKS-1:0] ram_rd_en;
  logic [1:0][STAGE_BANKS-1:0][BANK_AW-1:0] ram_rd_addr;

  // phase b reads two consecutive words, which sit in different banks
  logic [WORD_W-1:0] b_word_next;
  logic [1:0] b_bank_q;
  logic [1:0] b_written_q;
  logic b_half_q;

  assign b_word_next = b_word_i + 1'b1;

  always_comb begin
    ram_rd_en   = '0;
    ram_rd_addr = '0;
    for (int unsigned b = 0; b < STAGE_BANKS; b++) begin
      ram_rd_en[a_half_i][b]   = op_valid_i[b];
      ram_rd_addr[a_half_i][b] = BANK_AW'(op_addr_i[b]);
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

  for (genvar bank = 0; bank < STAGE_BANKS; bank++) begin : g_bank
    for (genvar half = 0; half < 2; half++) begin : g_half
      assign rd_en_o[bank][half]   = ram_rd_en[half][bank];
      assign rd_addr_o[bank][half] = ram_rd_addr[half][bank];
    end
  end

  // the banks return the written bit of the word on each read port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_bank_q <= '0;
      b_written_q <= '0;
      b_half_q <= 1'b0;
    end else if (b_rd_valid_i) begin
      b_bank_q <= b_word_i[1:0];
      b_half_q <= b_half_i;
      b_written_q[0] <= rd_written_i[b_word_i[1:0]][b_half_i];
      b_written_q[1] <= b_second_i && rd_written_i[b_word_next[1:0]][b_half_i];
    end
  end

  assign rd_half_o = b_half_q;
  assign b_data_o[0] = b_written_q[0] ? rd_data_i[b_bank_q] : '0;
  assign b_data_o[1] = b_written_q[1] ? rd_data_i[b_bank_q+1'b1] : '0;
  assign col_written_o = col_written_q;

  `GDR_ASSERT(halves_apart, (b_rd_valid_i && (|op_valid_i)) |-> (b_half_i != a_half_i))
  `GDR_ASSERT(word_in_range, b_rd_valid_i |-> (32'(b_word_i) + 32'(b_second_i) < BUF_COLS * NB_MAX))
  `GDR_ASSERT_KNOWN(b_rd_valid_known, b_rd_valid_i)

endmodule
