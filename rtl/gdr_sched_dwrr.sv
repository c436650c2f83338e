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
    input logic [NUM_QUEUES-1:0] eligible_i,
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

  logic signed [ DEFICIT_W-1:0] engine_q       [NUM_QUEUES];
  logic signed [ DEFICIT_W-1:0] fe_q           [NUM_QUEUES];
  logic        [  CREDIT_W-1:0] engine_credit_q[NUM_QUEUES];
  logic        [  CREDIT_W-1:0] fe_credit_q    [NUM_QUEUES];
  logic        [   QUEUE_W-1:0] last_q;
  logic        [NUM_QUEUES-1:0] entitled;
  logic        [NUM_QUEUES-1:0] candidates;
  logic                         round;

  function automatic logic signed [DEFICIT_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > SUM_MAX) begin
      return SUM_MAX[DEFICIT_W-1:0];
    end else if (value < SUM_MIN) begin
      return SUM_MIN[DEFICIT_W-1:0];
    end
    return value[DEFICIT_W-1:0];
  endfunction

  // credit per round, a weight of zero counting as one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        engine_credit_q[q] <= '0;
        fe_credit_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [7:0] weight;
        weight = (queue_cfg_i[q].weight == '0) ? 8'd1 : queue_cfg_i[q].weight;
        engine_credit_q[q] <= CREDIT_W'(weight) * CREDIT_W'(quantum_i);
        fe_credit_q[q] <= CREDIT_W'(weight) * CREDIT_W'(fe_quantum_i);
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
        logic signed [SUM_W-1:0] engine_base;
        logic signed [SUM_W-1:0] fe_base;
        logic signed [SUM_W-1:0] engine_add;
        logic signed [SUM_W-1:0] fe_add;
        logic signed [SUM_W-1:0] correction;
        logic signed [SUM_W-1:0] engine_sum;
        logic signed [SUM_W-1:0] fe_sum;
        logic signed [DEFICIT_W-1:0] engine_next;
        logic signed [DEFICIT_W-1:0] fe_next;

        // a round adds one credit to the debt, or sets a credit balance to exactly one credit
        engine_base = SUM_W'(engine_q[q]);
        fe_base = SUM_W'(fe_q[q]);
        engine_add = '0;
        fe_add = '0;
        if (round && eligible_i[q]) begin
          if (!engine_q[q][DEFICIT_W-1]) begin
            engine_base = '0;
          end
          if (!fe_q[q][DEFICIT_W-1]) begin
            fe_base = '0;
          end
          engine_add = SUM_W'(engine_credit_q[q]);
          fe_add = SUM_W'(fe_credit_q[q]);
        end
        if (charge_valid_i && (charge_queue_i == QUEUE_W'(q))) begin
          engine_add = -SUM_W'(charge_cycles_i);
          fe_add = -SUM_W'(charge_fe_cycles_i);
        end
        correction = '0;
        if (correct_valid_i && (correct_queue_i == QUEUE_W'(q))) begin
          correction = SUM_W'(correct_cycles_i);
        end
        engine_sum = engine_base + engine_add + correction;
        fe_sum = fe_base + fe_add;

        engine_next = saturate(engine_sum);
        fe_next = saturate(fe_sum);

        // a queue with nothing waiting keeps its debt but drops its credit
        if (!backlog_i[q]) begin
          if (!engine_next[DEFICIT_W-1]) begin
            engine_next = '0;
          end
          if (!fe_next[DEFICIT_W-1]) begin
            fe_next = '0;
          end
        end
        engine_q[q] <= engine_next;
        fe_q[q] <= fe_next;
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
