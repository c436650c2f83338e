`include "gdr_assert.svh"

module gdr_sched_dwrr
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic                         clk_i,
    // sampled by disable iff in the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdr_queue_cfg_t               queue_cfg_i [NUM_QUEUES],
    input logic           [CYCLE_W-1:0] quantum_i,
    input logic           [CYCLE_W-1:0] fe_quantum_i,

    // queue status
    input logic [NUM_QUEUES-1:0] backlog_i,
    input logic [NUM_QUEUES-1:0] ready_i,

    // choice
    input  logic               pick_i,
    output logic               grant_valid_o,
    output logic [QUEUE_W-1:0] grant_queue_o,

    // charge at dispatch
    input logic               charge_valid_i,
    input logic [QUEUE_W-1:0] charge_queue_i,
    input logic [CYCLE_W-1:0] charge_cycles_i,
    input logic [CYCLE_W-1:0] charge_fe_cycles_i,

    // estimate replaced by the measured engine cycles
    input logic                           correct_valid_i,
    input logic        [     QUEUE_W-1:0] correct_queue_i,
    input logic signed [CORRECTION_W-1:0] correct_cycles_i,

    output logic signed [DEFICIT_W-1:0] deficit_o[NUM_QUEUES]
);

  localparam int unsigned CREDIT_W = 8 + CYCLE_W;
  localparam int unsigned SUM_W = DEFICIT_W + 3;
  localparam logic signed [SUM_W-1:0] SUM_MAX = SUM_W'({1'b0, {(DEFICIT_W - 1) {1'b1}}});
  localparam logic signed [SUM_W-1:0] SUM_MIN = -SUM_MAX - 1;

  logic signed [   DEFICIT_W-1:0] engine_q       [NUM_QUEUES];
  logic signed [   DEFICIT_W-1:0] fe_q           [NUM_QUEUES];
  logic        [    CREDIT_W-1:0] engine_credit_q[NUM_QUEUES];
  logic        [    CREDIT_W-1:0] fe_credit_q    [NUM_QUEUES];
  logic        [    CREDIT_W-1:0] engine_part_q  [NUM_QUEUES] [2];
  logic        [    CREDIT_W-1:0] fe_part_q      [NUM_QUEUES] [2];
  logic        [     QUEUE_W-1:0] last_q;
  logic        [  NUM_QUEUES-1:0] entitled;
  logic        [  NUM_QUEUES-1:0] candidates;
  logic                           round;
  logic signed [   DEFICIT_W-1:0] engine_next    [NUM_QUEUES];
  logic signed [CORRECTION_W-1:0] correction_q   [NUM_QUEUES];
  logic signed [   DEFICIT_W-1:0] fe_next        [NUM_QUEUES];

  // the sum fits when its top bits agree, otherwise it clips toward its sign
  function automatic logic signed [DEFICIT_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    logic [SUM_W-DEFICIT_W:0] top;
    top = value[SUM_W-1:DEFICIT_W-1];
    if ((top == '0) || (top == '1)) begin
      return value[DEFICIT_W-1:0];
    end
    return value[SUM_W-1] ? SUM_MIN[DEFICIT_W-1:0] : SUM_MAX[DEFICIT_W-1:0];
  endfunction

  // credit per round, a weight of zero counting as one
  // The product is formed over two cycles from the two halves of the weight, which only
  // delays a change of weight or quantum by one more cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        engine_part_q[q] <= '{default: '0};
        fe_part_q[q] <= '{default: '0};
        engine_credit_q[q] <= '0;
        fe_credit_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [7:0] weight;
        weight = (queue_cfg_i[q].weight == '0) ? 8'd1 : queue_cfg_i[q].weight;
        engine_part_q[q][0] <= CREDIT_W'(weight[3:0]) * CREDIT_W'(quantum_i);
        engine_part_q[q][1] <= CREDIT_W'(weight[7:4]) * CREDIT_W'(quantum_i);
        fe_part_q[q][0] <= CREDIT_W'(weight[3:0]) * CREDIT_W'(fe_quantum_i);
        fe_part_q[q][1] <= CREDIT_W'(weight[7:4]) * CREDIT_W'(fe_quantum_i);
        engine_credit_q[q] <= engine_part_q[q][0] + (engine_part_q[q][1] << 4);
        fe_credit_q[q] <= fe_part_q[q][0] + (fe_part_q[q][1] << 4);
      end
    end
  end

  // choice among entitled queues, round robin after the last one served
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      entitled[q] = !engine_q[q][DEFICIT_W-1] && !fe_q[q][DEFICIT_W-1];
    end
    candidates = ready_i & entitled;

    grant_valid_o = 1'b0;
    grant_queue_o = '0;
    for (int step = NUM_QUEUES; step >= 1; step--) begin
      logic [QUEUE_W-1:0] queue;
      queue = last_q + QUEUE_W'(step);
      if (candidates[queue]) begin
        grant_valid_o = pick_i;
        grant_queue_o = queue;
      end
    end
  end

  assign round = pick_i && (candidates == '0) && (ready_i != '0);

  // deficit update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        engine_q[q] <= '0;
        fe_q[q] <= '0;
      end
      last_q <= QUEUE_W'(NUM_QUEUES - 1);
    end else begin
      if (grant_valid_o) begin
        last_q <= grant_queue_o;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        engine_q[q] <= engine_next[q];
        fe_q[q] <= fe_next[q];
      end
    end
  end

  // A correction lands one cycle late, which is harmless because it trails the end of the
  // decode by a variable time anyway.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        correction_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        correction_q[q] <= '0;
        if (correct_valid_i && (correct_queue_i == QUEUE_W'(q))) begin
          correction_q[q] <= correct_cycles_i;
        end
      end
    end
  end

  // Every candidate sum is formed from registers and the round or charge only selects one,
  // to keep the round decision out of the 35-bit add. A round and a charge never meet, so
  // the priority between them is free.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic signed [SUM_W-1:0] engine_own;
      logic signed [SUM_W-1:0] fe_own;
      logic signed [SUM_W-1:0] engine_debt;
      logic signed [SUM_W-1:0] fe_debt;
      logic signed [SUM_W-1:0] correction;
      logic signed [DEFICIT_W-1:0] engine_keep;
      logic signed [DEFICIT_W-1:0] engine_charged;
      logic signed [DEFICIT_W-1:0] engine_round;
      logic signed [DEFICIT_W-1:0] fe_charged;
      logic signed [DEFICIT_W-1:0] fe_round;

      // a round adds one credit to the debt, or sets a credit balance to exactly one credit
      engine_own = SUM_W'(engine_q[q]);
      fe_own = SUM_W'(fe_q[q]);
      engine_debt = engine_q[q][DEFICIT_W-1] ? engine_own : '0;
      fe_debt = fe_q[q][DEFICIT_W-1] ? fe_own : '0;
      correction = SUM_W'(correction_q[q]);

      engine_keep = saturate(engine_own + correction);
      engine_charged = saturate(engine_own - SUM_W'(charge_cycles_i) + correction);
      engine_round = saturate(engine_debt + SUM_W'(engine_credit_q[q]) + correction);
      fe_charged = saturate(fe_own - SUM_W'(charge_fe_cycles_i));
      fe_round = saturate(fe_debt + SUM_W'(fe_credit_q[q]));

      engine_next[q] = engine_keep;
      fe_next[q] = fe_q[q];
      if (charge_valid_i && (charge_queue_i == QUEUE_W'(q))) begin
        engine_next[q] = engine_charged;
        fe_next[q] = fe_charged;
      end else if (round) begin
        engine_next[q] = engine_round;
        fe_next[q] = fe_round;
      end

      // An idle queue drops its credit but its debt is repaid by every round, so a queue that
      // offers no more than its share comes back from idle with its debt paid.
      if (!backlog_i[q]) begin
        if (!engine_next[q][DEFICIT_W-1]) begin
          engine_next[q] = '0;
        end
        if (!fe_next[q][DEFICIT_W-1]) begin
          fe_next[q] = '0;
        end
      end
    end
  end

  assign deficit_o = engine_q;

  `GDR_ASSERT(grant_is_ready, grant_valid_o |-> ready_i[grant_queue_o])
  `GDR_ASSERT(grant_is_entitled, grant_valid_o |-> entitled[grant_queue_o])
  `GDR_ASSERT(no_round_with_candidate, round |-> !grant_valid_o)
  `GDR_ASSERT(no_charge_in_round, round |-> !charge_valid_i)
  `GDR_ASSERT(charge_known, charge_valid_i |-> !$isunknown({charge_queue_i, charge_cycles_i}))

endmodule
