`include "gdr_assert.svh"

module gdr_rr_stage_bank
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
#(
    parameter  int unsigned LANES      = 384,
    localparam int unsigned NB_MAX     = (LANES + BLOCK_LANES - 1) / BLOCK_LANES,
    localparam int unsigned BANK_DEPTH = (BUF_COLS * NB_MAX + STAGE_BANKS - 1) / STAGE_BANKS,
    localparam int unsigned BANK_AW    = $clog2(BANK_DEPTH)
) (
    input  logic                                clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [            1:0]              clear_i,
    input  logic                                a_half_i,
    input  logic                                op_valid_i,
    input  logic [    BANK_AW-1:0]              op_addr_i,
    input  logic [BLOCK_LANES-1:0][  LLR_W-1:0] op_data_i,
    input  logic [            1:0]              rd_en_i,
    input  logic [            1:0][BANK_AW-1:0] rd_addr_i,
    output logic [            1:0]              rd_written_o,
    input  logic                                rd_half_i,
    output logic [BLOCK_LANES-1:0][  ACC_W-1:0] rd_data_o,
    output logic                                stage_valid_o,
    output logic                                write_valid_o,
    output logic                                write_half_o
);

  localparam int unsigned RAM_W = BLOCK_LANES * ACC_W;

  typedef logic [BLOCK_LANES-1:0][ACC_W-1:0] acc_word_t;

  // written bit per word, cleared in one cycle at job start
  logic [1:0][BANK_DEPTH-1:0] written_q;

  // read-modify-write pipeline: read, accumulate, write
  logic s_valid_q;
  logic [BANK_AW-1:0] s_addr_q;
  logic [BLOCK_LANES-1:0][LLR_W-1:0] s_data_q;
  logic s_half_q;
  logic w_valid_q;
  logic [BANK_AW-1:0] w_addr_q;
  acc_word_t w_data_q;
  logic w_half_q;
  logic w2_valid_q;
  logic [BANK_AW-1:0] w2_addr_q;
  acc_word_t w2_data_q;
  logic w2_half_q;
  acc_word_t sum;

  // one ram per half
  acc_word_t [1:0] ram_rd_data;
  logic [1:0] ram_wr_en;

  always_comb begin
    ram_wr_en = '0;
    ram_wr_en[w_half_q] = w_valid_q;
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    gdr_ram_1r1w #(
        .WIDTH (RAM_W),
        .DEPTH (BANK_DEPTH),
        .ADDR_W(BANK_AW)
    ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_en_i[half]),
        .rd_addr_i(rd_addr_i[half]),
        .rd_data_o(ram_rd_data[half]),
        .wr_en_i  (ram_wr_en[half]),
        .wr_addr_i(w_addr_q),
        .wr_data_i(w_data_q)
    );
  end

  always_comb begin
    acc_word_t old;
    // the two writes still in flight are newer than the ram contents
    if (w_valid_q && (w_addr_q == s_addr_q) && (w_half_q == s_half_q)) begin
      old = w_data_q;
    end else if (w2_valid_q && (w2_addr_q == s_addr_q) && (w2_half_q == s_half_q)) begin
      old = w2_data_q;
    end else if (written_q[s_half_q][s_addr_q]) begin
      old = ram_rd_data[s_half_q];
    end else begin
      old = '0;
    end
    for (int unsigned x = 0; x < BLOCK_LANES; x++) begin
      sum[x] = old[x] + {{(ACC_W - LLR_W) {s_data_q[x][LLR_W-1]}}, s_data_q[x]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_valid_q  <= 1'b0;
      s_addr_q   <= '0;
      s_half_q   <= 1'b0;
      w_valid_q  <= 1'b0;
      w_addr_q   <= '0;
      w_half_q   <= 1'b0;
      w2_valid_q <= 1'b0;
      w2_addr_q  <= '0;
      w2_half_q  <= 1'b0;
    end else begin
      s_valid_q  <= op_valid_i;
      s_addr_q   <= op_addr_i;
      s_half_q   <= a_half_i;
      w_valid_q  <= s_valid_q;
      w_addr_q   <= s_addr_q;
      w_half_q   <= s_half_q;
      w2_valid_q <= w_valid_q;
      w2_addr_q  <= w_addr_q;
      w2_half_q  <= w_half_q;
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
    end else begin
      for (int unsigned h = 0; h < 2; h++) begin
        if (clear_i[h]) begin
          written_q[h] <= '0;
        end else if (s_valid_q && (s_half_q == 1'(h))) begin
          written_q[h][s_addr_q] <= 1'b1;
        end
      end
    end
  end

  // written bit of the word on each read port
  for (genvar half = 0; half < 2; half++) begin : g_written
    assign rd_written_o[half] = written_q[half][rd_addr_i[half]];
  end

  assign rd_data_o = ram_rd_data[rd_half_i];
  assign stage_valid_o = s_valid_q;
  assign write_valid_o = w_valid_q;
  assign write_half_o = w_half_q;

  `GDR_ASSERT_KNOWN(op_valid_known, op_valid_i)

endmodule
