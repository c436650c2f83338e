`include "gdr_assert.svh"

module gdr_sched_dwrr_pick
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic           clk_i,
    // sampled by disable iff in the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdr_queue_cfg_t queue_cfg_i[NUM_QUEUES],

    // queue status
    input logic [NUM_QUEUES-1:0] eligible_i,
    input logic [NUM_QUEUES-1:0] ready_i,
    input logic [NUM_QUEUES-1:0] short_of_work_i,
    input logic [NUM_QUEUES-1:0] sparse_i,

    // deficits and round credits of every queue
    input logic signed [DEFICIT_W-1:0] deficit_i   [NUM_QUEUES],
    input logic signed [DEFICIT_W-1:0] fe_deficit_i[NUM_QUEUES],
    input logic        [  CYCLE_W+7:0] credit_i    [NUM_QUEUES],
    input logic        [  CYCLE_W+7:0] fe_credit_i [NUM_QUEUES],

    // choice
    input  logic               pick_i,
    input  logic               charge_valid_i,
    output logic               grant_valid_o,
    output logic [QUEUE_W-1:0] grant_queue_o,

    // round chosen in the cycle before, applied to the deficits
    output logic round_o
);

  localparam int unsigned SUM_W = DEFICIT_W + 1;
  localparam int unsigned LOG_W = MSB_W + LOG_FRAC_W;
  localparam int unsigned KEY_W = LOG_W + 1;
  localparam int unsigned HOLD = 3;

  logic [NUM_QUEUES-1:0] above_q;
  logic [NUM_QUEUES-1:0] entitled;
  logic [NUM_QUEUES-1:0] candidates;
  logic [NUM_QUEUES-1:0] holding;
  logic [NUM_QUEUES-1:0] near_q;
  logic [NUM_QUEUES-1:0] fill;
  logic [NUM_QUEUES-1:0] pool;
  logic [NUM_QUEUES-1:0] grant;
  logic [     LOG_W-1:0] weight_term_q[NUM_QUEUES];
  logic [     KEY_W-1:0] key_q        [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] order_q      [NUM_QUEUES];
  logic [      HOLD-1:0] hold_q;
  logic                  pick;
  logic                  round;
  logic                  round_q;

  // base-2 logarithm, the position of the leading one and the bits below it as the fraction
  function automatic logic [LOG_W-1:0] log_of(input logic [DEFICIT_W-2:0] value);
    logic [LOG_W-1:0] result;
    result = '0;
    for (int bit_index = 0; bit_index < DEFICIT_W - 1; bit_index++) begin
      if (value[bit_index]) begin
        result = {MSB_W'(bit_index), LOG_FRAC_W'(({value, LOG_FRAC_W'(0)}) >> bit_index)};
      end
    end
    return result;
  endfunction

  // order of the queues by deficit per credit
  // The quantum is common to all queues, so De / Ce orders as De / w, compared as logarithms.
  // Key and order take two cycles, so a choice waits three cycles after a charge or a round.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        weight_term_q[q] <= '0;
        key_q[q] <= '0;
        order_q[q] <= '0;
      end
    end else begin
      hold_q <= {hold_q[HOLD-2:0], charge_valid_i || round};
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [7:0] weight;
        logic [KEY_W-1:0] key;
        weight = (queue_cfg_i[q].weight == '0) ? 8'd1 : queue_cfg_i[q].weight;
        weight_term_q[q] <= LOG_W'(1 << (LOG_W - 2)) - log_of((DEFICIT_W - 1)'(weight));
        key = KEY_W'(log_of(deficit_i[q][DEFICIT_W-2:0])) + KEY_W'(weight_term_q[q]);
        key_q[q] <= deficit_i[q][DEFICIT_W-1] ? '0 : key;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int other = 0; other < NUM_QUEUES; other++) begin
          logic first;
          first = (above_q[q] && !above_q[other]) || ((above_q[q] == above_q[other]) && (q < other));
          order_q[q][other] <= (key_q[q] > key_q[other]) || ((key_q[q] == key_q[other]) && first);
        end
      end
    end
  end

  // choice among entitled queues
  // No choice is made while a round or a charge settles, so every choice sees the credit of
  // all rounds and the order of the latest deficits.
  assign pick = pick_i && !round_q && (hold_q == '0);

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      entitled[q] = !deficit_i[q][DEFICIT_W-1] && !fe_deficit_i[q][DEFICIT_W-1];
    end
  end

  // one round would make a queue entitled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [SUM_W-1:0] engine_after;
        logic [SUM_W-1:0] fe_after;
        engine_after = SUM_W'(deficit_i[q]) + SUM_W'(credit_i[q]);
        fe_after = SUM_W'(fe_deficit_i[q]) + SUM_W'(fe_credit_i[q]);
        near_q[q] <= !engine_after[SUM_W-1] && !fe_after[SUM_W-1];
      end
    end
  end

  // Ready queues with credit go first. While a queue with credit waits to be dispatched, a
  // queue in debt may only fill an engine that is short of work or start a sparse job.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      holding[q] = eligible_i[q] && entitled[q] && (queue_cfg_i[q].slot_limit != '0);
    end
  end
  assign candidates = ready_i & entitled;
  assign fill = ready_i & (short_of_work_i | (sparse_i & near_q));
  assign pool = (candidates != '0) ? candidates : ((holding != '0) ? fill : '0);

  // the queue of the pool ahead of every other, which the order makes unique
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      grant[q] = pool[q] && ((~pool | order_q[q] | (NUM_QUEUES'(1) << q)) == '1);
    end
  end
  assign grant_valid_o = pick && (pool != '0);

  always_comb begin
    grant_queue_o = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (grant[q]) begin
        grant_queue_o = grant_queue_o | QUEUE_W'(q);
      end
    end
  end

  assign round = pick && (candidates == '0) && (holding == '0) && (ready_i != '0);

  // served queue and round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '0;
      round_q <= 1'b0;
    end else begin
      if (grant_valid_o) begin
        above_q <= ~(grant | (grant - 1'b1));
      end
      round_q <= round;
    end
  end

  assign round_o = round_q;

`ifndef SYNTHESIS
  logic credit_held;

  // an eligible queue with both deficits non-negative and a slot limit, read from the deficits
  always_comb begin
    credit_held = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (eligible_i[q] && (deficit_i[q] >= 0) && (fe_deficit_i[q] >= 0)
          && (queue_cfg_i[q].slot_limit != '0)) begin
        credit_held = 1'b1;
      end
    end
  end
`endif

  `GDR_ASSERT(grant_one_hot, $onehot0(grant))
  `GDR_ASSERT(grant_when_candidate, (pick && (candidates != '0)) |-> (grant != '0))
  `GDR_ASSERT(grant_is_ready, grant_valid_o |-> ready_i[grant_queue_o])
  `GDR_ASSERT(grant_entitled_first,
              (grant_valid_o && (candidates != '0)) |-> entitled[grant_queue_o])
  `GDR_ASSERT(
      grant_in_debt_only_to_fill,
      (grant_valid_o && !entitled[grant_queue_o]) |-> ((holding != '0) && fill[grant_queue_o]))
  `GDR_ASSERT(no_round_while_credit_held, round |-> !credit_held)
  `GDR_ASSERT(no_round_with_candidate, round |-> !grant_valid_o)
  `GDR_ASSERT(no_grant_in_round, round_q |-> !grant_valid_o)
  `GDR_ASSERT(no_charge_in_round, (round || round_q) |-> !charge_valid_i)

endmodule
