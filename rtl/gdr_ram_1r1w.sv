`include "gdr_assert.svh"

module gdr_ram_1r1w #(
  parameter int unsigned WIDTH = 64,
  parameter int unsigned DEPTH = 64,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i
);

`ifdef GDR_ASAP7_MACROS
  localparam int unsigned BITS = WIDTH * DEPTH;

  if (BITS > 4096) begin : g_macro
    // tile over the one-read one-write register-file macros
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] row_data;
    logic [ROW_W-1:0] rd_row_q;
    logic [COLS*TILE_WIDTH-1:0] wr_data_pad;

    assign wr_data_pad = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wr_data_i};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_row_q <= '0;
      end else if (rd_en_i) begin
        rd_row_q <= (ROWS > 1) ? ROW_W'(rd_addr_i >> TILE_AW) : '0;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic rd_hit;
      logic wr_hit;

      assign rd_hit = rd_en_i && ((ROWS == 1) || (ROW_W'(rd_addr_i >> TILE_AW) == ROW_W'(row)));
      assign wr_hit = wr_en_i && ((ROWS == 1) || (ROW_W'(wr_addr_i >> TILE_AW) == ROW_W'(row)));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_tile (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (rd_hit),
            .raddr_in (TILE_AW'(rd_addr_i)),
            .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (wr_hit),
            .waddr_in (TILE_AW'(wr_addr_i)),
            .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (rd_hit),
            .raddr_in (TILE_AW'(rd_addr_i)),
            .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (wr_hit),
            .waddr_in (TILE_AW'(wr_addr_i)),
            .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_tile (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (rd_hit),
            .raddr_in (TILE_AW'(rd_addr_i)),
            .rdata_out(row_data[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .wen_in   (wr_hit),
            .waddr_in (TILE_AW'(wr_addr_i)),
            .wdata_in (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end

    assign rd_data_o = row_data[rd_row_q][WIDTH-1:0];
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // contents are not reset; every word is written before it is read
    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem[wr_addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_data_q <= mem[rd_addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  `GDR_ASSERT(rd_addr_in_range, rd_en_i |-> (32'(rd_addr_i) < DEPTH))
  `GDR_ASSERT(wr_addr_in_range, wr_en_i |-> (32'(wr_addr_i) < DEPTH))
  `GDR_ASSERT_KNOWN(wr_en_known, wr_en_i)
  `GDR_ASSERT_KNOWN(rd_en_known, rd_en_i)

endmodule
