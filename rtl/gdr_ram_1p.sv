`include "gdr_assert.svh"

module gdr_ram_1p #(
  parameter int unsigned WIDTH = 256,
  parameter int unsigned DEPTH = 256,
  parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  output logic [WIDTH-1:0]  rd_data_o
);

`ifdef GDR_ASAP7_MACROS
  localparam int unsigned BITS = WIDTH * DEPTH;

  if (BITS > 4096) begin : g_macro
    // tile over the single-port macros, which have no write mask
    // narrow deep arrays use the 2048x39 macro, everything else the 256-bit ones
    localparam int unsigned TILE_DEPTH = (DEPTH <= 64) ? 64
                                       : (((WIDTH <= 39) && (DEPTH > 256)) ? 2048 : 256);
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 2048) ? 39 : 256;
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] row_data;
    logic [ROW_W-1:0] row_q;
    logic [COLS*TILE_WIDTH-1:0] wr_data_pad;

    assign wr_data_pad = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wr_data_i};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        row_q <= '0;
      end else if (en_i && !we_i) begin
        row_q <= (ROWS > 1) ? ROW_W'(addr_i >> TILE_AW) : '0;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic hit;

      assign hit = en_i && ((ROWS == 1) || (ROW_W'(addr_i >> TILE_AW) == ROW_W'(row)));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (TILE_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_tile (
            .clk    (clk_i),
            .ce_in  (hit),
            .we_in  (we_i),
            .addr_in(TILE_AW'(addr_i)),
            .wd_in  (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 256) begin : g_256x256
          fakeram7_256x256 u_tile (
            .clk    (clk_i),
            .ce_in  (hit),
            .we_in  (we_i),
            .addr_in(TILE_AW'(addr_i)),
            .wd_in  (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_tile (
            .clk    (clk_i),
            .ce_in  (hit),
            .we_in  (we_i),
            .addr_in(TILE_AW'(addr_i)),
            .wd_in  (wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_data[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    assign rd_data_o = row_data[row_q][WIDTH-1:0];
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_q;

    // contents are not reset; every word is written before it is read
    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem[addr_i] <= wr_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rd_data_q <= mem[addr_i];
      end
    end

    assign rd_data_o = rd_data_q;
  end

  `GDR_ASSERT(addr_in_range, en_i |-> (32'(addr_i) < DEPTH))
  `GDR_ASSERT_KNOWN(en_known, en_i)

endmodule
