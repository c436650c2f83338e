`include "gdr_assert.svh"

module gdr_sched_dwrr_queue
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter int unsigned QUEUE = 0
) (
    input logic               clk_i,
    // sampled by disable iff in the assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [        7:0] weight_i,
    input logic [CYCLE_W-1:0] quantum_i,
    input logic [CYCLE_W-1:0] fe_quantum_i,
    input logic               active_i,

    // round chosen in the cycle before
    input logic round_i,

    // charge at dispatch
    input logic                      charge_valid_i,
    input logic        [QUEUE_W-1:0] charge_queue_i,
    input logic        [CYCLE_W-1:0] charge_cycles_i,
    input logic signed [  CYCLE_W:0] fe_charge_neg_i,
    // charges with the margin added and taken away
    input logic signed [DEFICIT_W:0] charge_cap_i,
    input logic signed [DEFICIT_W:0] charge_floor_i,
    input logic signed [DEFICIT_W:0] fe_charge_cap_i,
    input logic signed [DEFICIT_W:0] fe_charge_floor_i,

    // estimate replaced by the measured engine cycles
    input logic                           correct_valid_i,
    input logic        [     QUEUE_W-1:0] correct_queue_i,
    input logic signed [CORRECTION_W-1:0] correct_cycles_i,

    output logic signed [DEFICIT_W-1:0] deficit_o,
    output logic signed [DEFICIT_W-1:0] fe_deficit_o,
    output logic        [  CYCLE_W+7:0] credit_o,
    output logic        [  CYCLE_W+7:0] fe_credit_o
);

  localparam int unsigned CREDIT_W = 8 + CYCLE_W;
  localparam int unsigned ADJUST_W = CORRECTION_W + 1;
  localparam int unsigned ROUND_ADD_W = CREDIT_W + 2;
  localparam int unsigned SUM_W = DEFICIT_W + 1;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam logic signed [SUM_W-1:0] LIMIT_MARGIN = SUM_W'(32768);

  logic signed [  DEFICIT_W-1:0] engine_q;
  logic signed [  DEFICIT_W-1:0] fe_q;
  logic        [   CREDIT_W-1:0] engine_credit_q;
  logic        [   CREDIT_W-1:0] fe_credit_q;
  logic        [   CREDIT_W-1:0] engine_part_q      [2];
  logic        [   CREDIT_W-1:0] fe_part_q          [2];
  logic signed [   ADJUST_W-1:0] adjust_q;
  logic                          fe_charge_q;
  logic signed [  DEFICIT_W-1:0] engine_next;
  logic signed [  DEFICIT_W-1:0] fe_next;
  logic signed [      SUM_W-1:0] engine_cap_q;
  logic signed [      SUM_W-1:0] engine_floor_q;
  logic signed [      SUM_W-1:0] fe_cap_q;
  logic signed [      SUM_W-1:0] fe_floor_q;
  logic signed [      SUM_W-1:0] round_floor_q;
  logic signed [      SUM_W-1:0] fe_round_floor_q;
  logic signed [      SUM_W-1:0] cap_charge_q;
  logic signed [      SUM_W-1:0] floor_charge_q;
  logic signed [      SUM_W-1:0] fe_cap_charge_q;
  logic signed [      SUM_W-1:0] fe_floor_charge_q;
  logic signed [      SUM_W-1:0] cap_room_q;
  logic signed [      SUM_W-1:0] floor_room_q;
  logic signed [ROUND_ADD_W-1:0] round_add_q;
  logic signed [      SUM_W-1:0] round_cap_room_q;
  logic signed [      SUM_W-1:0] round_floor_room_q;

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
      engine_part_q <= '{default: '0};
      fe_part_q <= '{default: '0};
      engine_credit_q <= '0;
      fe_credit_q <= '0;
      engine_cap_q <= '0;
      engine_floor_q <= '0;
      fe_cap_q <= '0;
      fe_floor_q <= '0;
      round_floor_q <= '0;
      fe_round_floor_q <= '0;
    end else begin
      logic [7:0] weight;
      weight = (weight_i == '0) ? 8'd1 : weight_i;
      engine_part_q[0] <= CREDIT_W'(weight[3:0]) * CREDIT_W'(quantum_i);
      engine_part_q[1] <= CREDIT_W'(weight[7:4]) * CREDIT_W'(quantum_i);
      fe_part_q[0] <= CREDIT_W'(weight[3:0]) * CREDIT_W'(fe_quantum_i);
      fe_part_q[1] <= CREDIT_W'(weight[7:4]) * CREDIT_W'(fe_quantum_i);
      engine_credit_q <= engine_part_q[0] + (engine_part_q[1] << 4);
      fe_credit_q <= fe_part_q[0] + (fe_part_q[1] << 4);

      // limits, and the lowest deficit a round can start from without ending below them
      engine_cap_q <= SUM_W'(engine_credit_q) + LIMIT_MARGIN;
      engine_floor_q <= -SUM_W'(engine_credit_q) - LIMIT_MARGIN;
      fe_cap_q <= SUM_W'(fe_credit_q) + LIMIT_MARGIN;
      fe_floor_q <= -SUM_W'(fe_credit_q) - LIMIT_MARGIN;
      round_floor_q <= -(SUM_W'(engine_credit_q) << 1) - LIMIT_MARGIN;
      fe_round_floor_q <= -(SUM_W'(fe_credit_q) << 1) - LIMIT_MARGIN;
    end
  end

  // Limits moved by the charge, formed whether or not the charge is for this queue, so the
  // charged queue needs no select. Each is formed from the credit beside the limit it moves,
  // not from the limit register, so a charged update compares with limits of the same age as
  // an update without a charge and a deficit cannot pass a limit in the cycle after it moves.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_charge_q <= '0;
      floor_charge_q <= '0;
      fe_cap_charge_q <= '0;
      fe_floor_charge_q <= '0;
    end else begin
      cap_charge_q <= SUM_W'(engine_credit_q) + charge_cap_i;
      floor_charge_q <= charge_floor_i - SUM_W'(engine_credit_q);
      fe_cap_charge_q <= SUM_W'(fe_credit_q) + fe_charge_cap_i;
      fe_floor_charge_q <= fe_charge_floor_i - SUM_W'(fe_credit_q);
    end
  end

  // charge, correction and round, registered one cycle ahead of the deficits
  // The charge and the correction are folded into one narrow sum here, so the deficit sees a
  // single addend. The round credit carries the same correction because a round replaces the
  // plain update in its cycle. The room left to each limit is formed beside every addend, so
  // the deficit is compared with the room instead of the sum with the limit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_charge_q <= 1'b0;
      adjust_q <= '0;
      cap_room_q <= '0;
      floor_room_q <= '0;
      round_add_q <= '0;
      round_cap_room_q <= '0;
      round_floor_room_q <= '0;
    end else begin
      logic signed [ADJUST_W-1:0] correction;
      logic                       charge_here;
      correction = '0;
      if (correct_valid_i && (correct_queue_i == QUEUE_W'(QUEUE))) begin
        correction = ADJUST_W'(correct_cycles_i);
      end
      charge_here = charge_valid_i && (charge_queue_i == QUEUE_W'(QUEUE));
      fe_charge_q <= charge_here;
      adjust_q <= charge_here ? (correction - ADJUST_W'(charge_cycles_i)) : correction;
      cap_room_q <= pick_sum(
          charge_here, cap_charge_q - SUM_W'(correction), engine_cap_q - SUM_W'(correction)
      );
      floor_room_q <= pick_sum(
          charge_here, floor_charge_q - SUM_W'(correction), engine_floor_q - SUM_W'(correction)
      );
      round_add_q <= ROUND_ADD_W'(split_add(SUM_W'(engine_credit_q), SUM_W'(correction)));
      round_cap_room_q <= LIMIT_MARGIN - SUM_W'(correction);
      round_floor_room_q <= round_floor_q - SUM_W'(correction);
    end
  end

  // deficit update
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q <= '0;
      fe_q <= '0;
    end else begin
      engine_q <= engine_next;
      fe_q <= fe_next;
    end
  end

  // Both outcomes are formed and limited in parallel, and the registered round only selects.
  // Every sum stays within its limits, so none needs saturation.
  always_comb begin
    logic signed [    SUM_W-1:0] engine_own;
    logic signed [    SUM_W-1:0] fe_own;
    logic signed [    SUM_W-1:0] fe_cap_room;
    logic signed [    SUM_W-1:0] fe_floor_room;
    logic signed [DEFICIT_W-1:0] engine_plain;
    logic signed [DEFICIT_W-1:0] engine_round;
    logic signed [DEFICIT_W-1:0] fe_plain;
    logic signed [DEFICIT_W-1:0] fe_round;

    engine_own = SUM_W'(engine_q);
    fe_own = SUM_W'(fe_q);
    fe_cap_room = fe_charge_q ? fe_cap_charge_q : fe_cap_q;
    fe_floor_room = fe_charge_q ? fe_floor_charge_q : fe_floor_q;

    engine_plain = DEFICIT_W'(split_add(engine_own, SUM_W'(adjust_q)));
    engine_round = DEFICIT_W'(split_add(engine_own, SUM_W'(round_add_q)));
    fe_plain = fe_charge_q ? DEFICIT_W'(split_add(fe_own, SUM_W'(fe_charge_neg_i))) : fe_q;
    fe_round = DEFICIT_W'(split_add(fe_own, SUM_W'(fe_credit_q)));

    // limits
    if (engine_own > cap_room_q) begin
      engine_plain = DEFICIT_W'(engine_cap_q);
    end else if (engine_own < floor_room_q) begin
      engine_plain = DEFICIT_W'(engine_floor_q);
    end
    if (engine_own > round_cap_room_q) begin
      engine_round = DEFICIT_W'(engine_cap_q);
    end else if (engine_own < round_floor_room_q) begin
      engine_round = DEFICIT_W'(engine_floor_q);
    end
    if (fe_own > fe_cap_room) begin
      fe_plain = DEFICIT_W'(fe_cap_q);
    end else if (fe_own < fe_floor_room) begin
      fe_plain = DEFICIT_W'(fe_floor_q);
    end
    if (fe_own > LIMIT_MARGIN) begin
      fe_round = DEFICIT_W'(fe_cap_q);
    end else if (fe_own < fe_round_floor_q) begin
      fe_round = DEFICIT_W'(fe_floor_q);
    end

    engine_plain = idle_clip(engine_plain, active_i);
    engine_round = idle_clip(engine_round, active_i);
    fe_plain = idle_clip(fe_plain, active_i);
    fe_round = idle_clip(fe_round, active_i);

    engine_next = round_i ? engine_round : engine_plain;
    fe_next = round_i ? fe_round : fe_plain;
  end

  assign deficit_o = engine_q;
  assign fe_deficit_o = fe_q;
  assign credit_o = engine_credit_q;
  assign fe_credit_o = fe_credit_q;

`ifndef SYNTHESIS
  // Both deficits stay within their limits once these have held for three cycles, which
  // covers the stages from the weight to the room registers.
  logic signed [SUM_W-1:0] engine_cap_seen_q[2];
  logic signed [SUM_W-1:0] fe_cap_seen_q    [2];
  logic                    within_limits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_cap_seen_q <= '{default: '0};
      fe_cap_seen_q <= '{default: '0};
    end else begin
      engine_cap_seen_q <= '{engine_cap_q, engine_cap_seen_q[0]};
      fe_cap_seen_q <= '{fe_cap_q, fe_cap_seen_q[0]};
    end
  end

  always_comb begin
    logic signed [SUM_W-1:0] engine_limit;
    logic signed [SUM_W-1:0] fe_limit;
    within_limits = 1'b1;
    engine_limit = engine_cap_seen_q[0];
    fe_limit = fe_cap_seen_q[0];
    if ((engine_cap_q == engine_limit) && (engine_cap_seen_q[1] == engine_limit)
        && ((SUM_W'(engine_q) > engine_limit) || (SUM_W'(engine_q) < -engine_limit))) begin
      within_limits = 1'b0;
    end
    if ((fe_cap_q == fe_limit) && (fe_cap_seen_q[1] == fe_limit)
        && ((SUM_W'(fe_q) > fe_limit) || (SUM_W'(fe_q) < -fe_limit))) begin
      within_limits = 1'b0;
    end
  end

  `GDR_ASSERT(deficits_within_limits, within_limits)
`endif

  `GDR_ASSERT(no_charge_applied_in_round, round_i |-> !fe_charge_q)

endmodule
