`include "gdr_prove.svh"

module gdr_circ_shifter_prop
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 8,
    parameter int unsigned WIDTH = 2,
    parameter int unsigned STAGES = 2,
    localparam int unsigned LEVELS = $clog2(LANES + 1),
    localparam int unsigned BUS_W = LANES * WIDTH,
    localparam int unsigned STIM_W = 1 + 2 * LEVELS + BUS_W
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic              valid_raw;
  logic [LEVELS-1:0] zc_raw;
  logic [LEVELS-1:0] shift_raw;
  logic [BUS_W-1:0] data;
  logic              valid;
  logic [  ZC_W-1:0] zc;
  logic [  ZC_W-1:0] shift;
  logic              out_valid;
  logic [BUS_W-1:0] out_data;
  logic [BUS_W-1:0] expected;

  logic [STAGES-1:0] valid_pipe_q;
  logic [STAGES-1:0][BUS_W-1:0] expected_pipe_q;

  // every zc from 1 to LANES and every shift up to zc
  assign {valid_raw, zc_raw, shift_raw, data} = stim_i;
  assign zc = ZC_W'(zc_raw);
  assign shift = ZC_W'(shift_raw);
  assign valid = valid_raw && (zc != '0) && (zc <= ZC_W'(LANES)) && (shift <= zc);

  gdr_circ_shifter #(
      .LANES (LANES),
      .WIDTH (WIDTH),
      .STAGES(STAGES)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid),
      .zc_i   (zc),
      .shift_i(shift),
      .data_i (data),
      .valid_o(out_valid),
      .data_o (out_data)
  );

  // direct rotation: lane l takes lane (l + shift) mod zc, lanes from zc up are zero
  always_comb begin
    expected = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [LEVELS:0] source;
      source = (LEVELS + 1)'(lane) + (LEVELS + 1)'(shift_raw);
      if (source >= (LEVELS + 1)'(zc_raw)) begin
        source = source - (LEVELS + 1)'(zc_raw);
      end
      if ((LEVELS + 1)'(lane) < (LEVELS + 1)'(zc_raw)) begin
        expected[lane*WIDTH+:WIDTH] = data[32'(source)*WIDTH+:WIDTH];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= STAGES'({valid_pipe_q, valid});
    end
  end

  always_ff @(posedge clk_i) begin
    expected_pipe_q[0] <= expected;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      expected_pipe_q[stage] <= expected_pipe_q[stage-1];
    end
  end

  `GDR_PROVE(p_latency, out_valid == valid_pipe_q[STAGES-1])
  `GDR_PROVE(p_rotation, !out_valid || (out_data == expected_pipe_q[STAGES-1]))

  `GDR_PROVE_COVER(c_full_zc_last_shift, valid && (zc == ZC_W'(LANES)) && (shift == zc - 1'b1))
  `GDR_PROVE_COVER(c_shift_equals_zc, valid && (shift == zc) && (zc > 1))
  `GDR_PROVE_COVER(c_smallest_zc, valid && (zc == 1))

endmodule
