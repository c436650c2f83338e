`include "gdr_assert.svh"

module gdr_out_deseg_carry
  import gdr_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // a new release reads its queue's carry and clears the captured word
    input  logic               accept_i,
    input  logic [QUEUE_W-1:0] read_queue_i,
    output logic [ DATA_W-1:0] read_data_o,

    // payload end of a block that leaves its transport block open
    input logic              capture_i,
    input logic [DATA_W-1:0] word_data_i,

    // finished block, its captured word becomes the queue's carry
    input logic               write_i,
    input logic [QUEUE_W-1:0] write_queue_i
);

  logic [DATA_W-1:0] carry_q;

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      carry_q <= word_data_i;
    end else if (accept_i) begin
      carry_q <= '0;
    end
  end

  gdr_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(NUM_QUEUES)
  ) u_carry_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (accept_i),
      .rd_addr_i(read_queue_i),
      .rd_data_o(read_data_o),
      .wr_en_i  (write_i),
      .wr_addr_i(write_queue_i),
      .wr_data_i(carry_q)
  );

`ifndef SYNTHESIS
  logic captured_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
    end else if (capture_i) begin
      captured_q <= 1'b1;
    end else if (accept_i || write_i) begin
      captured_q <= 1'b0;
    end
  end
`endif

  // a read of the queue whose carry is written in the same cycle returns the old word
  `GDR_ASSERT(read_apart_from_write, !(accept_i && write_i && (read_queue_i == write_queue_i)))
  `GDR_ASSERT(capture_apart_from_accept, !(capture_i && accept_i))
  `GDR_ASSERT(one_capture_per_block, capture_i |-> !captured_q)
  `GDR_ASSERT(write_after_capture, write_i |-> captured_q)

endmodule
