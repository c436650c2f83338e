`include "gdr_assert.svh"

module gdr_rr_divider #(
    parameter int unsigned DIVIDEND_W = 17,
    parameter int unsigned DIVISOR_W = 15,
    parameter int unsigned QUOT_W = 6
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [DIVIDEND_W-1:0] dividend_i,
    input  logic [ DIVISOR_W-1:0] divisor_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic [    QUOT_W-1:0] quotient_o,
    output logic [DIVIDEND_W-1:0] remainder_o
);

  localparam int unsigned TRIAL_W = DIVISOR_W + QUOT_W;
  localparam int unsigned STEP_W = $clog2(QUOT_W + 1);
  localparam int unsigned CMP_W = (TRIAL_W > DIVIDEND_W) ? TRIAL_W : DIVIDEND_W;
  localparam int unsigned CHECK_W = DIVIDEND_W + DIVISOR_W + QUOT_W;

  logic [DIVIDEND_W-1:0] rem_d, rem_q;
  logic [TRIAL_W-1:0] trial_d, trial_q;
  logic [QUOT_W-1:0] quot_d, quot_q;
  logic [STEP_W-1:0] steps_d, steps_q;
  logic busy_d, busy_q;
  logic done_d, done_q;
  logic fits;

  assign fits = CMP_W'(rem_q) >= CMP_W'(trial_q);

  always_comb begin
    rem_d   = rem_q;
    trial_d = trial_q;
    quot_d  = quot_q;
    steps_d = steps_q;
    busy_d  = busy_q;
    done_d  = 1'b0;

    if (start_i) begin
      rem_d   = dividend_i;
      trial_d = TRIAL_W'(divisor_i) << (QUOT_W - 1);
      quot_d  = '0;
      steps_d = STEP_W'(QUOT_W);
      busy_d  = 1'b1;
    end else if (busy_q) begin
      // restoring step, one quotient bit per cycle
      if (fits) begin
        rem_d  = rem_q - DIVIDEND_W'(trial_q);
        quot_d = {quot_q[QUOT_W-2:0], 1'b1};
      end else begin
        quot_d = {quot_q[QUOT_W-2:0], 1'b0};
      end
      trial_d = trial_q >> 1;
      steps_d = steps_q - 1'b1;
      if (steps_q == STEP_W'(1)) begin
        busy_d = 1'b0;
        done_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rem_q   <= '0;
      trial_q <= '0;
      quot_q  <= '0;
      steps_q <= '0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      rem_q   <= rem_d;
      trial_q <= trial_d;
      quot_q  <= quot_d;
      steps_q <= steps_d;
      busy_q  <= busy_d;
      done_q  <= done_d;
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quotient_o = quot_q;
  assign remainder_o = rem_q;

  `GDR_ASSERT(no_start_while_busy, start_i |-> !busy_q)
  `GDR_ASSERT(divisor_nonzero, start_i |-> (divisor_i != '0))
  `GDR_ASSERT(quotient_fits, start_i |-> (CHECK_W'(dividend_i) < (CHECK_W'(divisor_i) << QUOT_W)))

endmodule
