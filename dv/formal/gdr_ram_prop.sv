`include "gdr_prove.svh"

module gdr_ram_prop #(
    parameter int unsigned WIDTH = 2,
    parameter int unsigned DEPTH = 5,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned STIM_W = 5 + 3 * ADDR_W + 2 * WIDTH
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic              rd_en_raw;
  logic              wr_en_raw;
  logic              port_en_raw;
  logic              port_we;
  logic              unused_stim;
  logic [ADDR_W-1:0] rd_addr;
  logic [ADDR_W-1:0] wr_addr;
  logic [ADDR_W-1:0] port_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] port_wr_data;
  logic              rd_en;
  logic              wr_en;
  logic              port_en;
  logic [ WIDTH-1:0] rd_data;
  logic [ WIDTH-1:0] port_rd_data;

  // contents written since reset, one shadow per RAM
  logic [DEPTH-1:0][WIDTH-1:0] shadow_q;
  logic [DEPTH-1:0] written_q;
  logic [DEPTH-1:0][WIDTH-1:0] port_shadow_q;
  logic [DEPTH-1:0] port_written_q;
  logic [WIDTH-1:0] expected_q;
  logic expected_known_q;
  logic [WIDTH-1:0] port_expected_q;
  logic port_expected_known_q;

  assign {rd_en_raw, wr_en_raw, port_en_raw, port_we, unused_stim, rd_addr, wr_addr, port_addr,
          wr_data, port_wr_data} = stim_i;
  assign rd_en = rd_en_raw && (32'(rd_addr) < DEPTH);
  assign wr_en = wr_en_raw && (32'(wr_addr) < DEPTH);
  assign port_en = port_en_raw && (32'(port_addr) < DEPTH);

  gdr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_1r1w (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
  );

  gdr_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram_1p (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .en_i     (port_en),
      .we_i     (port_we),
      .addr_i   (port_addr),
      .wr_data_i(port_wr_data),
      .rd_data_o(port_rd_data)
  );

  // a read in the cycle of a write to the same word returns the old word
  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      shadow_q[wr_addr] <= wr_data;
    end
    if (rd_en) begin
      expected_q <= shadow_q[rd_addr];
    end
    if (port_en && port_we) begin
      port_shadow_q[port_addr] <= port_wr_data;
    end
    if (port_en && !port_we) begin
      port_expected_q <= port_shadow_q[port_addr];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      expected_known_q <= 1'b0;
      port_written_q <= '0;
      port_expected_known_q <= 1'b0;
    end else begin
      if (wr_en) begin
        written_q[wr_addr] <= 1'b1;
      end
      if (rd_en) begin
        expected_known_q <= written_q[rd_addr];
      end
      if (port_en && port_we) begin
        port_written_q[port_addr] <= 1'b1;
      end
      if (port_en && !port_we) begin
        port_expected_known_q <= port_written_q[port_addr];
      end
    end
  end

  // read data holds until the next read
  `GDR_PROVE(p_1r1w_read, !expected_known_q || (rd_data == expected_q))
  `GDR_PROVE(p_1p_read, !port_expected_known_q || (port_rd_data == port_expected_q))

  `GDR_PROVE_COVER(c_read_during_write, rd_en && wr_en && (rd_addr == wr_addr) && written_q[rd_addr])
  `GDR_PROVE_COVER(c_last_word, rd_en && (32'(rd_addr) == DEPTH - 1) && written_q[rd_addr])

endmodule
