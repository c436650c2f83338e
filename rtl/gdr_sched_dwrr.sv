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
    input logic [NUM_QUEUES-1:0] active_i,
    input logic [NUM_QUEUES-1:0] eligible_i,
    input logic [NUM_QUEUES-1:0] ready_i,
    input logic [NUM_QUEUES-1:0] short_of_work_i,
    input logic [NUM_QUEUES-1:0] sparse_i,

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

    output logic signed [DEFICIT_W-1:0] deficit_o   [NUM_QUEUES],
    output logic signed [DEFICIT_W-1:0] fe_deficit_o[NUM_QUEUES]
);

  localparam int unsigned CREDIT_W = 8 + CYCLE_W;
  localparam int unsigned ADJUST_W = CORRECTION_W + 1;
  localparam int unsigned ROUND_ADD_W = CREDIT_W + 2;
  localparam int unsigned SUM_W = DEFICIT_W + 1;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam logic signed [SUM_W-1:0] LIMIT_MARGIN = SUM_W'(32768);
  localparam int unsigned LOG_W = MSB_W + LOG_FRAC_W;
  localparam int unsigned KEY_W = LOG_W + 1;
  localparam int unsigned HOLD = 3;

  logic signed [  DEFICIT_W-1:0] engine_q          [NUM_QUEUES];
  logic signed [  DEFICIT_W-1:0] fe_q              [NUM_QUEUES];
  logic        [   CREDIT_W-1:0] engine_credit_q   [NUM_QUEUES];
  logic        [   CREDIT_W-1:0] fe_credit_q       [NUM_QUEUES];
  logic        [   CREDIT_W-1:0] engine_part_q     [NUM_QUEUES] [2];
  logic        [   CREDIT_W-1:0] fe_part_q         [NUM_QUEUES] [2];
  logic        [ NUM_QUEUES-1:0] above_q;
  logic        [ NUM_QUEUES-1:0] entitled;
  logic        [ NUM_QUEUES-1:0] candidates;
  logic        [ NUM_QUEUES-1:0] holding;
  logic        [ NUM_QUEUES-1:0] near_q;
  logic        [ NUM_QUEUES-1:0] fill;
  logic        [ NUM_QUEUES-1:0] pool;
  logic        [ NUM_QUEUES-1:0] grant;
  logic        [      LOG_W-1:0] weight_term_q     [NUM_QUEUES];
  logic        [      KEY_W-1:0] key_q             [NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0] order_q           [NUM_QUEUES];
  logic        [       HOLD-1:0] hold_q;
  logic                          pick;
  logic                          round;
  logic                          round_q;
  logic signed [   ADJUST_W-1:0] adjust_q          [NUM_QUEUES];
  logic        [ NUM_QUEUES-1:0] fe_charge_q;
  logic signed [      CYCLE_W:0] fe_charge_neg_q;
  logic signed [  DEFICIT_W-1:0] engine_next       [NUM_QUEUES];
  logic signed [  DEFICIT_W-1:0] fe_next           [NUM_QUEUES];
  logic signed [      SUM_W-1:0] engine_cap_q      [NUM_QUEUES];
  logic signed [      SUM_W-1:0] engine_floor_q    [NUM_QUEUES];
  logic signed [      SUM_W-1:0] fe_cap_q          [NUM_QUEUES];
  logic signed [      SUM_W-1:0] fe_floor_q        [NUM_QUEUES];
  logic signed [      SUM_W-1:0] round_floor_q     [NUM_QUEUES];
  logic signed [      SUM_W-1:0] fe_round_floor_q  [NUM_QUEUES];
  logic signed [      SUM_W-1:0] cap_charge_q      [NUM_QUEUES];
  logic signed [      SUM_W-1:0] floor_charge_q    [NUM_QUEUES];
  logic signed [      SUM_W-1:0] fe_cap_charge_q   [NUM_QUEUES];
  logic signed [      SUM_W-1:0] fe_floor_charge_q [NUM_QUEUES];
  logic signed [      SUM_W-1:0] cap_room_q        [NUM_QUEUES];
  logic signed [      SUM_W-1:0] floor_room_q      [NUM_QUEUES];
  logic signed [ROUND_ADD_W-1:0] round_add_q       [NUM_QUEUES];
  logic signed [      SUM_W-1:0] round_cap_room_q  [NUM_QUEUES];
  logic signed [      SUM_W-1:0] round_floor_room_q[NUM_QUEUES];

  // The mapped adders ripple, so every deficit sum selects its upper half on the carry of
  // the lower half. The select is written as gates to keep synthesis from sharing the two
  // upper adders behind a mux.
  function automatic logic signed [SUM_W-1:0] split_add(input logic signed [SUM_W-1:0] a,
                                                        input logic signed [SUM_W-1:0] b);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_0;
    logic [HIGH_W-1:0] high_1;
    logic [HIGH_W-1:0] carry;
    low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    high_0 = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W];
    high_1 = a[SUM_W-1:LOW_W] + b[SUM_W-1:LOW_W] + 1'b1;
    carry = {HIGH_W{low[LOW_W]}};
    return {(high_0 & ~carry) | (high_1 & carry), low[LOW_W-1:0]};
  endfunction

  // The charge arrives late, so both rooms are formed and the charge only selects. The
  // select is written as gates to keep synthesis from sharing the two subtractors.
  function automatic logic signed [SUM_W-1:0] pick_sum(input logic select,
                                                       input logic signed [SUM_W-1:0] when_set,
                                                       input logic signed [SUM_W-1:0] when_clear);
    return (when_set & {SUM_W{select}}) | (when_clear & {SUM_W{!select}});
  endfunction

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

  // an idle queue keeps a debt but no credit
  function automatic logic signed [DEFICIT_W-1:0] idle_clip(
      input logic signed [DEFICIT_W-1:0] value, input logic active);
    return (!active && !value[DEFICIT_W-1]) ? '0 : value;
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
        engine_cap_q[q] <= '0;
        engine_floor_q[q] <= '0;
        fe_cap_q[q] <= '0;
        fe_floor_q[q] <= '0;
        round_floor_q[q] <= '0;
        fe_round_floor_q[q] <= '0;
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

        // limits, and the lowest deficit a round can start from without ending below them
        engine_cap_q[q] <= SUM_W'(engine_credit_q[q]) + LIMIT_MARGIN;
        engine_floor_q[q] <= -SUM_W'(engine_credit_q[q]) - LIMIT_MARGIN;
        fe_cap_q[q] <= SUM_W'(fe_credit_q[q]) + LIMIT_MARGIN;
        fe_floor_q[q] <= -SUM_W'(fe_credit_q[q]) - LIMIT_MARGIN;
        round_floor_q[q] <= engine_floor_q[q] - SUM_W'(engine_credit_q[q]);
        fe_round_floor_q[q] <= fe_floor_q[q] - SUM_W'(fe_credit_q[q]);
      end
    end
  end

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
        key = KEY_W'(log_of(engine_q[q][DEFICIT_W-2:0])) + KEY_W'(weight_term_q[q]);
        key_q[q] <= engine_q[q][DEFICIT_W-1] ? '0 : key;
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
      entitled[q] = !engine_q[q][DEFICIT_W-1] && !fe_q[q][DEFICIT_W-1];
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
        engine_after = SUM_W'(engine_q[q]) + SUM_W'(engine_credit_q[q]);
        fe_after = SUM_W'(fe_q[q]) + SUM_W'(fe_credit_q[q]);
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

  // Limits moved by the charge, formed for every queue so the charged queue needs no
  // select. The engine charge is set at the choice, at least three cycles ahead of the
  // charge. The front-end limits are used a cycle after the charge, so their sums may take
  // the front-end charge in the charge cycle itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cap_charge_q[q] <= '0;
        floor_charge_q[q] <= '0;
        fe_cap_charge_q[q] <= '0;
        fe_floor_charge_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        cap_charge_q[q] <= engine_cap_q[q] + SUM_W'(charge_cycles_i);
        floor_charge_q[q] <= engine_floor_q[q] + SUM_W'(charge_cycles_i);
        fe_cap_charge_q[q] <= fe_cap_q[q] + SUM_W'(charge_fe_cycles_i);
        fe_floor_charge_q[q] <= fe_floor_q[q] + SUM_W'(charge_fe_cycles_i);
      end
    end
  end

  // charge, correction and round, registered one cycle ahead of the deficits
  // The charge and the correction of a queue are folded into one narrow sum here, so the
  // deficit sees a single addend. The round credit carries the same correction because a
  // round replaces the plain update in its cycle. The room left to each limit is formed
  // beside every addend, so the deficit is compared with the room instead of the sum with
  // the limit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= 1'b0;
      fe_charge_q <= '0;
      fe_charge_neg_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        adjust_q[q] <= '0;
        cap_room_q[q] <= '0;
        floor_room_q[q] <= '0;
        round_add_q[q] <= '0;
        round_cap_room_q[q] <= '0;
        round_floor_room_q[q] <= '0;
      end
    end else begin
      round_q <= round;
      fe_charge_neg_q <= -$signed({1'b0, charge_fe_cycles_i});
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic signed [ADJUST_W-1:0] correction;
        logic                       charge_here;
        correction = '0;
        if (correct_valid_i && (correct_queue_i == QUEUE_W'(q))) begin
          correction = ADJUST_W'(correct_cycles_i);
        end
        charge_here = charge_valid_i && (charge_queue_i == QUEUE_W'(q));
        fe_charge_q[q] <= charge_here;
        adjust_q[q] <= charge_here ? (correction - ADJUST_W'(charge_cycles_i)) : correction;
        cap_room_q[q] <= pick_sum(
            charge_here, cap_charge_q[q] - SUM_W'(correction), engine_cap_q[q] - SUM_W'(correction)
        );
        floor_room_q[q] <= pick_sum(
            charge_here,
            floor_charge_q[q] - SUM_W'(correction),
            engine_floor_q[q] - SUM_W'(correction)
        );
        round_add_q[q] <= ROUND_ADD_W'(split_add(SUM_W'(engine_credit_q[q]), SUM_W'(correction)));
        round_cap_room_q[q] <= LIMIT_MARGIN - SUM_W'(correction);
        round_floor_room_q[q] <= round_floor_q[q] - SUM_W'(correction);
      end
    end
  end

  // deficit update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        engine_q[q] <= '0;
        fe_q[q] <= '0;
      end
      above_q <= '0;
    end else begin
      if (grant_valid_o) begin
        above_q <= ~(grant | (grant - 1'b1));
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        engine_q[q] <= engine_next[q];
        fe_q[q] <= fe_next[q];
      end
    end
  end

  // Both outcomes are formed and limited in parallel, and the registered round only selects.
  // Every sum stays within its limits, so none needs saturation.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic signed [    SUM_W-1:0] engine_own;
      logic signed [    SUM_W-1:0] fe_own;
      logic signed [    SUM_W-1:0] fe_cap_room;
      logic signed [    SUM_W-1:0] fe_floor_room;
      logic signed [DEFICIT_W-1:0] engine_plain;
      logic signed [DEFICIT_W-1:0] engine_round;
      logic signed [DEFICIT_W-1:0] fe_plain;
      logic signed [DEFICIT_W-1:0] fe_round;

      engine_own = SUM_W'(engine_q[q]);
      fe_own = SUM_W'(fe_q[q]);
      fe_cap_room = fe_charge_q[q] ? fe_cap_charge_q[q] : fe_cap_q[q];
      fe_floor_room = fe_charge_q[q] ? fe_floor_charge_q[q] : fe_floor_q[q];

      engine_plain = DEFICIT_W'(split_add(engine_own, SUM_W'(adjust_q[q])));
      engine_round = DEFICIT_W'(split_add(engine_own, SUM_W'(round_add_q[q])));
      fe_plain = fe_charge_q[q] ? DEFICIT_W'(split_add(fe_own, SUM_W'(fe_charge_neg_q))) : fe_q[q];
      fe_round = DEFICIT_W'(split_add(fe_own, SUM_W'(fe_credit_q[q])));

      // limits
      if (engine_own > cap_room_q[q]) begin
        engine_plain = DEFICIT_W'(engine_cap_q[q]);
      end else if (engine_own < floor_room_q[q]) begin
        engine_plain = DEFICIT_W'(engine_floor_q[q]);
      end
      if (engine_own > round_cap_room_q[q]) begin
        engine_round = DEFICIT_W'(engine_cap_q[q]);
      end else if (engine_own < round_floor_room_q[q]) begin
        engine_round = DEFICIT_W'(engine_floor_q[q]);
      end
      if (fe_own > fe_cap_room) begin
        fe_plain = DEFICIT_W'(fe_cap_q[q]);
      end else if (fe_own < fe_floor_room) begin
        fe_plain = DEFICIT_W'(fe_floor_q[q]);
      end
      if (fe_own > LIMIT_MARGIN) begin
        fe_round = DEFICIT_W'(fe_cap_q[q]);
      end else if (fe_own < fe_round_floor_q[q]) begin
        fe_round = DEFICIT_W'(fe_floor_q[q]);
      end

      engine_plain = idle_clip(engine_plain, active_i[q]);
      engine_round = idle_clip(engine_round, active_i[q]);
      fe_plain = idle_clip(fe_plain, active_i[q]);
      fe_round = idle_clip(fe_round, active_i[q]);

      engine_next[q] = round_q ? engine_round : engine_plain;
      fe_next[q] = round_q ? fe_round : fe_plain;
    end
  end

  assign deficit_o = engine_q;
  assign fe_deficit_o = fe_q;

`ifndef SYNTHESIS
  logic credit_held;

  // an eligible queue with both deficits non-negative and a slot limit, read from the deficits
  always_comb begin
    credit_held = 1'b0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (eligible_i[q] && (engine_q[q] >= 0) && (fe_q[q] >= 0)
          && (queue_cfg_i[q].slot_limit != '0)) begin
        credit_held = 1'b1;
      end
    end
  end

  // Every deficit stays within its limits once they have held for three cycles, which covers
  // the stages from the weight to the room registers.
  logic signed [SUM_W-1:0] engine_cap_seen_q[NUM_QUEUES][2];
  logic signed [SUM_W-1:0] fe_cap_seen_q    [NUM_QUEUES][2];
  logic                    within_limits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        engine_cap_seen_q[q] <= '{default: '0};
        fe_cap_seen_q[q] <= '{default: '0};
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        engine_cap_seen_q[q] <= '{engine_cap_q[q], engine_cap_seen_q[q][0]};
        fe_cap_seen_q[q] <= '{fe_cap_q[q], fe_cap_seen_q[q][0]};
      end
    end
  end

  always_comb begin
    within_limits = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      logic signed [SUM_W-1:0] engine_limit;
      logic signed [SUM_W-1:0] fe_limit;
      engine_limit = engine_cap_seen_q[q][0];
      fe_limit = fe_cap_seen_q[q][0];
      if ((engine_cap_q[q] == engine_limit) && (engine_cap_seen_q[q][1] == engine_limit)
          && ((SUM_W'(engine_q[q]) > engine_limit) || (SUM_W'(engine_q[q]) < -engine_limit))) begin
        within_limits = 1'b0;
      end
      if ((fe_cap_q[q] == fe_limit) && (fe_cap_seen_q[q][1] == fe_limit)
          && ((SUM_W'(fe_q[q]) > fe_limit) || (SUM_W'(fe_q[q]) < -fe_limit))) begin
        within_limits = 1'b0;
      end
    end
  end

  `GDR_ASSERT(deficits_within_limits, within_limits)

  // the engine charge has held since before the limit sums that use it
  logic [CYCLE_W-1:0] charge_cycles_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_cycles_seen_q <= '0;
    end else begin
      charge_cycles_seen_q <= charge_cycles_i;
    end
  end

  `GDR_ASSERT(charge_settled, charge_valid_i |-> (charge_cycles_i == charge_cycles_seen_q))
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
  `GDR_ASSERT(no_charge_applied_in_round, round_q |-> (fe_charge_q == '0))
  `GDR_ASSERT(charge_known, charge_valid_i |-> !$isunknown({charge_queue_i, charge_cycles_i}))

endmodule
