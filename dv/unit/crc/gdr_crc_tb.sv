module gdr_crc_tb (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         load_i,
    input  logic [ 23:0] init_i,
    input  logic         valid_i,
    input  logic [255:0] data_i,
    input  logic [  8:0] bits_i,
    output logic [ 23:0] crc24a_o,
    output logic [ 23:0] crc24b_o,
    output logic [ 15:0] crc16_o,
    output logic [  2:0] zero_o
);

  gdr_crc #(
      .CRC_W(24),
      .POLY (24'h864CFB)
  ) u_crc24a (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (load_i),
      .init_i (init_i),
      .valid_i(valid_i),
      .data_i (data_i),
      .bits_i (bits_i),
      .crc_o  (crc24a_o),
      .zero_o (zero_o[0])
  );

  gdr_crc #(
      .CRC_W(24),
      .POLY (24'h800063)
  ) u_crc24b (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (load_i),
      .init_i (init_i),
      .valid_i(valid_i),
      .data_i (data_i),
      .bits_i (bits_i),
      .crc_o  (crc24b_o),
      .zero_o (zero_o[1])
  );

  gdr_crc #(
      .CRC_W(16),
      .POLY (16'h1021)
  ) u_crc16 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (load_i),
      .init_i (init_i[15:0]),
      .valid_i(valid_i),
      .data_i (data_i),
      .bits_i (bits_i),
      .crc_o  (crc16_o),
      .zero_o (zero_o[2])
  );

endmodule
