`include "gdr_assert.svh"

module gdr_irq_coalesce (
    input  logic        clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [15:0] cpl_pi_i,
    input  logic [15:0] cpl_ci_i,
    input  logic [ 7:0] irq_count_i,
    input  logic [15:0] irq_timer_i,
    output logic        irq_o
);

  logic [15:0] pending;
  logic        empty;
  logic [15:0] age_q;
  logic [15:0] ci_q;
  logic        consumed;
  logic        irq_q;
  logic        count_hit;
  logic        timer_hit;

  assign pending = cpl_pi_i - cpl_ci_i;
  assign empty = (pending == '0);
  assign count_hit = (irq_count_i != '0) && (pending >= 16'(irq_count_i));
  assign timer_hit = (irq_timer_i != '0) && (age_q >= irq_timer_i) && !consumed;
  assign consumed = (cpl_ci_i != ci_q);

  // Restart the age at every consumer update, so it never exceeds the age of the oldest
  // unconsumed entry and the timer can fire late but never early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
      ci_q  <= '0;
      irq_q <= 1'b0;
    end else begin
      ci_q <= cpl_ci_i;
      if (empty || consumed) begin
        age_q <= '0;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end

      if (empty) begin
        irq_q <= 1'b0;
      end else if (count_hit || timer_hit) begin
        irq_q <= 1'b1;
      end
    end
  end

  assign irq_o = irq_q;

  `GDR_ASSERT(irq_needs_pending, irq_q |-> ($past(!empty)))
  `GDR_ASSERT(irq_falls_when_empty, empty |=> !irq_q)
  `GDR_ASSERT_KNOWN(irq_known, irq_o)
  `GDR_COVER(irq_by_timer, timer_hit && !count_hit && !irq_q)
  `GDR_COVER(timer_restarted, consumed && !empty && (age_q != '0))

endmodule
