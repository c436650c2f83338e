`include "gdr_assert.svh"

module gdr_out_slots
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned DEPTH = OUT_SLOTS * MAX_INFO_COLS,
    parameter int unsigned SLOT_ADDR_W = $clog2(DEPTH)
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // engine readout
    input  logic                  rd_valid_i[NUM_ENGINES],
    output logic                  rd_ready_o[NUM_ENGINES],
    input  logic [OUT_SLOT_W-1:0] rd_slot_i [NUM_ENGINES],
    input  logic [     COL_W-1:0] rd_col_i  [NUM_ENGINES],
    input  logic [     LANES-1:0] rd_bits_i [NUM_ENGINES],
    input  logic                  rd_last_i [NUM_ENGINES],

    // last column of a slot written
    output logic                  filled_valid_o,
    output logic [OUT_SLOT_W-1:0] filled_slot_o,

    // release read port, data one cycle after read_en_i
    input  logic                   read_en_i,
    input  logic [SLOT_ADDR_W-1:0] read_addr_i,
    output logic [      LANES-1:0] read_data_o
);

  logic                   run_q;
  logic                   prio_q;
  logic [NUM_ENGINES-1:0] grant;
  logic                   pick;
  logic                   write_d;
  logic                   write_q;
  logic [SLOT_ADDR_W-1:0] write_addr_d;
  logic [SLOT_ADDR_W-1:0] write_addr_q;
  logic [      LANES-1:0] write_bits_q;
  logic                   write_last_q;
  logic [ OUT_SLOT_W-1:0] write_slot_q;

  if (NUM_ENGINES != 2) begin : g_engine_count
    $error("gdr_out_slots arbitrates exactly two engines");
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // one column per cycle, round robin when both engines read out
  assign grant[0] = run_q && rd_valid_i[0] && (!rd_valid_i[1] || !prio_q);
  assign grant[1] = run_q && rd_valid_i[1] && (!rd_valid_i[0] || prio_q);
  assign pick = grant[1];

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_ready
    assign rd_ready_o[engine] = grant[engine];
  end

  assign write_d = |grant;
  assign write_addr_d = SLOT_ADDR_W'(rd_slot_i[pick]) * SLOT_ADDR_W'(MAX_INFO_COLS) + SLOT_ADDR_W'(rd_col_i[pick]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_q <= 1'b0;
      write_q <= 1'b0;
      write_last_q <= 1'b0;
    end else begin
      if (run_q && rd_valid_i[0] && rd_valid_i[1]) begin
        prio_q <= !pick;
      end
      write_q <= write_d;
      write_last_q <= write_d && rd_last_i[pick];
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_d) begin
      write_addr_q <= write_addr_d;
      write_bits_q <= rd_bits_i[pick];
      write_slot_q <= rd_slot_i[pick];
    end
  end

  gdr_ram_1r1w #(
      .WIDTH(LANES),
      .DEPTH(DEPTH)
  ) u_slot_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (read_en_i),
      .rd_addr_i(read_addr_i),
      .rd_data_o(read_data_o),
      .wr_en_i  (write_q),
      .wr_addr_i(write_addr_q),
      .wr_data_i(write_bits_q)
  );

  // the slot counts as filled in the cycle its last column is written
  assign filled_valid_o = write_q && write_last_q;
  assign filled_slot_o  = write_slot_q;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_checks
    logic                  valid;
    logic                  ready;
    logic [OUT_SLOT_W-1:0] slot;
    logic [     COL_W-1:0] col;

    assign valid = rd_valid_i[engine];
    assign ready = rd_ready_o[engine];
    assign slot  = rd_slot_i[engine];
    assign col   = rd_col_i[engine];

    logic                        stalled_q;
    logic [OUT_SLOT_W+COL_W-1:0] held_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stalled_q <= 1'b0;
      end else begin
        stalled_q <= valid && !ready;
      end
    end

    always_ff @(posedge clk_i) begin
      held_q <= {slot, col};
    end

    `GDR_ASSERT(col_in_range, valid |-> 32'(col) < MAX_INFO_COLS)
    `GDR_ASSERT(rd_hold, stalled_q |-> valid && ({slot, col} == held_q))
    `GDR_ASSERT_KNOWN(ready_known, ready)
  end
  `GDR_ASSERT(one_grant, !(grant[0] && grant[1]))
  `GDR_ASSERT(no_write_during_read_same_word,
              !(read_en_i && write_q && read_addr_i == write_addr_q))

endmodule
