`include "gdr_assert.svh"

module gdr_pool_pack
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
(
    input logic clk_i,
    // sampled by disable iff in the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // beat data and partial-beat read, when the beat is taken
    input logic                  beat_take_i,
    input gdr_jid_t              beat_jid_i,
    input logic     [BEAT_W-1:0] beat_data_i,

    // decision cycle
    input  gdr_jid_t              pack_jid_i,
    input  logic     [FILL_W-1:0] pack_fill_i,
    input  logic     [       5:0] pack_count_i,
    input  logic                  pack_keep_i,
    output logic     [BEAT_W-1:0] low_o,
    output logic     [BEAT_W-1:0] high_o
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;
  localparam int unsigned PART_LLRS = BEAT_LLRS - 1;
  localparam int unsigned PART_W = PART_LLRS * LLR_W;

  logic     [  BEAT_W-1:0] data_q;
  logic     [  PART_W-1:0] part_rd_data;
  logic     [  PART_W-1:0] part_held;
  logic     [  PART_W-1:0] part;
  logic     [  PART_W-1:0] part_next;
  logic     [2*BEAT_W-1:0] shifted;
  logic     [    FILL_W:0] fill_sum;
  logic                    fwd_valid_q;
  gdr_jid_t                fwd_jid_q;
  logic     [  PART_W-1:0] fwd_part_q;

  always_ff @(posedge clk_i) begin
    if (beat_take_i) begin
      data_q <= beat_data_i;
    end
  end

  // partial beat of every job, read when a beat is taken and written when it is accepted
  gdr_ram_1r1w #(
      .WIDTH(PART_W),
      .DEPTH(JOBS)
  ) u_part_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (beat_take_i),
      .rd_addr_i(beat_jid_i),
      .rd_data_o(part_rd_data),
      .wr_en_i  (pack_keep_i),
      .wr_addr_i(pack_jid_i),
      .wr_data_i(part_next)
  );

  // A beat of the same job accepted in the cycle before was written after this beat read
  // the RAM, so its partial beat comes from the forward register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= 1'b0;
      fwd_jid_q   <= '0;
    end else begin
      fwd_valid_q <= pack_keep_i;
      if (pack_keep_i) begin
        fwd_jid_q <= pack_jid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pack_keep_i) begin
      fwd_part_q <= part_next;
    end
  end

  assign part_held = (fwd_valid_q && (fwd_jid_q == pack_jid_i)) ? fwd_part_q : part_rd_data;

  // lanes at and above the fill are left over from older beats or never written
  always_comb begin
    for (int lane = 0; lane < PART_LLRS; lane++) begin
      part[lane*LLR_W+:LLR_W] = (FILL_W'(lane) < pack_fill_i) ? part_held[lane*LLR_W+:LLR_W] : '0;
    end
  end

  // beat moved up by the fill, one lane shift per fill bit
  always_comb begin
    shifted = {{BEAT_W{1'b0}}, data_q};
    for (int bit_index = 0; bit_index < FILL_W; bit_index++) begin
      if (pack_fill_i[bit_index]) begin
        shifted = shifted << (LLR_W << bit_index);
      end
    end
  end

  assign low_o = shifted[BEAT_W-1:0] | BEAT_W'(part);
  assign high_o = shifted[2*BEAT_W-1:BEAT_W];

  assign fill_sum = (FILL_W + 1)'(pack_fill_i) + (FILL_W + 1)'(pack_count_i);
  assign part_next = fill_sum[FILL_W] ? high_o[PART_W-1:0] : low_o[PART_W-1:0];

  `GDR_ASSERT(count_in_range,
              pack_keep_i |-> ((pack_count_i != '0) && (pack_count_i <= 6'(BEAT_LLRS))))
  `GDR_ASSERT_KNOWN(fwd_valid_known, fwd_valid_q)

endmodule
