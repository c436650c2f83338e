`include "gdr_prove.svh"

module gdr_crc_prop #(
    parameter int unsigned CRC_W = 24,
    parameter logic [CRC_W-1:0] POLY = CRC_W'(24'h800063),
    parameter int unsigned DATA_W = 8,
    localparam int unsigned BITS_W = $clog2(DATA_W + 1),
    localparam int unsigned STIM_W = 2 + CRC_W + DATA_W + BITS_W
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic              load;
  logic              valid_raw;
  logic [ CRC_W-1:0] init;
  logic [DATA_W-1:0] data;
  logic [BITS_W-1:0] bits;
  logic              valid;
  logic [ CRC_W-1:0] crc;
  logic              zero;
  logic [ CRC_W-1:0] model_d;
  logic [ CRC_W-1:0] model_q;
  logic [ CRC_W-1:0] exact_d;
  logic [ CRC_W-1:0] exact_q;
  logic              partial;
  logic              tail_q;
  logic              padded_q;
  logic [BITS_W-1:0] pad_q;

  assign {load, valid_raw, init, data, bits} = stim_i;
  assign valid = valid_raw && !load && (bits != '0) && (32'(bits) <= DATA_W);

  gdr_crc #(
      .CRC_W (CRC_W),
      .POLY  (POLY),
      .DATA_W(DATA_W)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (load),
      .init_i (init),
      .valid_i(valid),
      .data_i (data),
      .bits_i (bits),
      .crc_o  (crc),
      .zero_o (zero)
  );

  // bitwise registers, data bit 0 first
  // model_q steps over the whole beat with the bits from bits_i up taken as
  // zero, exact_q steps over the bits_i bits only
  always_comb begin
    model_d = model_q;
    exact_d = exact_q;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (BITS_W'(bit_index) < bits) begin
        exact_d = (exact_d << 1) ^ ((exact_d[CRC_W-1] ^ data[bit_index]) ? POLY : '0);
        model_d = (model_d << 1) ^ ((model_d[CRC_W-1] ^ data[bit_index]) ? POLY : '0);
      end else begin
        model_d = (model_d << 1) ^ (model_d[CRC_W-1] ? POLY : '0);
      end
    end
  end

  assign partial = valid && (32'(bits) < DATA_W);

  function automatic logic [CRC_W-1:0] zero_steps(input logic [CRC_W-1:0] value,
                                                  input logic [BITS_W-1:0] count);
    for (int unsigned step = 0; step < DATA_W; step++) begin
      if (BITS_W'(step) < count) begin
        value = (value << 1) ^ (value[CRC_W-1] ? POLY : '0);
      end
    end
    return value;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q <= '0;
      exact_q <= '0;
      tail_q <= 1'b0;
      padded_q <= 1'b0;
      pad_q <= '0;
    end else if (load) begin
      model_q <= init;
      exact_q <= init;
      tail_q <= 1'b0;
      padded_q <= 1'b0;
      pad_q <= '0;
    end else if (valid) begin
      model_q <= model_d;
      exact_q <= exact_d;
      tail_q <= partial;
      pad_q <= BITS_W'(DATA_W) - bits;
      padded_q <= padded_q || tail_q;
    end
  end

  `GDR_PROVE(p_crc, crc == model_q)
  `GDR_PROVE(p_zero, zero == (model_q == '0))
  `GDR_PROVE(p_exact, padded_q || tail_q || (crc == exact_q))
  `GDR_PROVE(p_tail, padded_q || !tail_q || (crc == zero_steps(exact_q, pad_q)))

  // a short last beat keeps the pass condition of a zero remainder
  `GDR_PROVE(p_check, padded_q || (zero == (exact_q == '0)))

  `GDR_PROVE_COVER(c_one_bit, valid && (bits == BITS_W'(1)))
  `GDR_PROVE_COVER(c_full_beat, valid && (32'(bits) == DATA_W))
  `GDR_PROVE_COVER(c_short_tail_pass, tail_q && !padded_q && zero)

endmodule
