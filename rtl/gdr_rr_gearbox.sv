`include "gdr_assert.svh"

module gdr_rr_gearbox
  import gdr_pkg::*;
  import gdr_rr_pkg::*;
#(
    parameter int unsigned IN_N  = 64,
    parameter int unsigned OUT_N = 64
) (
    input  logic                         clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         clear_i,
    input  logic                         push_i,
    input  logic [  GEAR_W:0]            push_count_i,
    input  logic [GEAR_W-1:0]            push_skip_i,
    input  logic [  IN_N-1:0][LLR_W-1:0] push_data_i,
    input  logic                         pop_i,
    input  logic [  GEAR_W:0]            pop_count_i,
    input  logic [GEAR_W-1:0]            pop_offset_i,
    output logic [ OUT_N-1:0][LLR_W-1:0] pop_data_o,
    output logic [  GEAR_W:0]            fill_o
);

  typedef logic [GEAR_SLOTS-1:0][LLR_W-1:0] ring_t;

  ring_t ring_q;
  logic [GEAR_W-1:0] wr_ptr_q;
  logic [GEAR_W-1:0] rd_ptr_q;
  logic [GEAR_W:0] fill_q;

  function automatic ring_t rotate_left(input ring_t value, input logic [GEAR_W-1:0] amount);
    ring_t result;
    result = value;
    for (int unsigned s = 0; s < GEAR_W; s++) begin
      ring_t shifted;
      for (int unsigned x = 0; x < GEAR_SLOTS; x++) begin
        shifted[x] = result[(x+GEAR_SLOTS-(1<<s))&(GEAR_SLOTS-1)];
      end
      if (amount[s]) begin
        result = shifted;
      end
    end
    return result;
  endfunction

  // push: input value skip + i lands in slot wr_ptr + i
  ring_t push_wide;
  ring_t push_ring;
  logic [GEAR_SLOTS-1:0] push_hit;

  always_comb begin
    push_wide = '0;
    for (int unsigned i = 0; i < IN_N; i++) begin
      push_wide[i] = push_data_i[i];
    end
    push_ring = rotate_left(push_wide, wr_ptr_q - push_skip_i);
    for (int unsigned x = 0; x < GEAR_SLOTS; x++) begin
      push_hit[x] = push_i && ((GEAR_W + 1)'(GEAR_W'(GEAR_W'(x) - wr_ptr_q)) < push_count_i);
    end
  end

  // pop: slot rd_ptr + i lands in output lane offset + i
  ring_t pop_ring;

  always_comb begin
    pop_ring = rotate_left(ring_q, pop_offset_i - rd_ptr_q);
    for (int unsigned x = 0; x < OUT_N; x++) begin
      if (((GEAR_W + 1)'(x) >= (GEAR_W + 1)'(pop_offset_i))
          && ((GEAR_W + 1)'(x) < (GEAR_W + 1)'(pop_offset_i) + pop_count_i)) begin
        pop_data_o[x] = pop_ring[x];
      end else begin
        pop_data_o[x] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      fill_q   <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= wr_ptr_q + GEAR_W'(push_count_i);
      end
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + GEAR_W'(pop_count_i);
      end
      fill_q <= fill_q + (push_i ? push_count_i : '0) - (pop_i ? pop_count_i : '0);
    end
  end

  // slots hold data only between a push and its pop
  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < GEAR_SLOTS; x++) begin
      if (push_hit[x]) begin
        ring_q[x] <= push_ring[x];
      end
    end
  end

  assign fill_o = fill_q;

  // a push may fill the slots that a pop in the same cycle empties
  `GDR_ASSERT(
      no_overflow,
      push_i |-> (32'(fill_q) + 32'(push_count_i) - (pop_i ? 32'(pop_count_i) : 0) <= GEAR_SLOTS))
  `GDR_ASSERT(no_underflow, pop_i |-> (pop_count_i <= fill_q))
  `GDR_ASSERT(push_count_range, push_i |-> (32'(push_count_i) + 32'(push_skip_i) <= IN_N))
  `GDR_ASSERT(pop_count_range, pop_i |-> (32'(pop_count_i) + 32'(pop_offset_i) <= OUT_N))

endmodule
