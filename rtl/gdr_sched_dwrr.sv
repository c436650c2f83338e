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

  localparam int unsigned SUM_W = DEFICIT_W + 1;
  localparam logic signed [SUM_W-1:0] LIMIT_MARGIN = SUM_W'(32768);

  logic        [CYCLE_W+7:0] credit          [NUM_QUEUES];
  logic        [CYCLE_W+7:0] fe_credit       [NUM_QUEUES];
  logic                      round_q;
  logic signed [  CYCLE_W:0] fe_charge_neg_q;
  logic signed [  SUM_W-1:0] charge_cap_q;
  logic signed [  SUM_W-1:0] charge_floor_q;
  logic signed [  SUM_W-1:0] fe_charge_cap;
  logic signed [  SUM_W-1:0] fe_charge_floor;

  // front-end charge, negated once for every queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fe_charge_neg_q <= '0;
    end else begin
      fe_charge_neg_q <= -$signed({1'b0, charge_fe_cycles_i});
    end
  end

  // Charges with the limit margin, once for every queue. The engine charge is set at the choice
  // and holds for at least two cycles before it is taken, so its sums are registered. The
  // front-end charge can be new in the charge cycle, and only the upper bits of its sums move.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_cap_q   <= '0;
      charge_floor_q <= '0;
    end else begin
      charge_cap_q   <= SUM_W'(charge_cycles_i) + LIMIT_MARGIN;
      charge_floor_q <= SUM_W'(charge_cycles_i) - LIMIT_MARGIN;
    end
  end

  assign fe_charge_cap   = SUM_W'(charge_fe_cycles_i) + LIMIT_MARGIN;
  assign fe_charge_floor = SUM_W'(charge_fe_cycles_i) - LIMIT_MARGIN;

  // deficits of each queue
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    gdr_sched_dwrr_queue #(
        .QUEUE(q)
    ) u_queue (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .weight_i         (queue_cfg_i[q].weight),
        .quantum_i        (quantum_i),
        .fe_quantum_i     (fe_quantum_i),
        .active_i         (active_i[q]),
        .round_i          (round_q),
        .charge_valid_i   (charge_valid_i),
        .charge_queue_i   (charge_queue_i),
        .charge_cycles_i  (charge_cycles_i),
        .fe_charge_neg_i  (fe_charge_neg_q),
        .charge_cap_i     (charge_cap_q),
        .charge_floor_i   (charge_floor_q),
        .fe_charge_cap_i  (fe_charge_cap),
        .fe_charge_floor_i(fe_charge_floor),
        .correct_valid_i  (correct_valid_i),
        .correct_queue_i  (correct_queue_i),
        .correct_cycles_i (correct_cycles_i),
        .deficit_o        (deficit_o[q]),
        .fe_deficit_o     (fe_deficit_o[q]),
        .credit_o         (credit[q]),
        .fe_credit_o      (fe_credit[q])
    );
  end

  // order and choice
  gdr_sched_dwrr_pick u_pick (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .queue_cfg_i    (queue_cfg_i),
      .eligible_i     (eligible_i),
      .ready_i        (ready_i),
      .short_of_work_i(short_of_work_i),
      .sparse_i       (sparse_i),
      .deficit_i      (deficit_o),
      .fe_deficit_i   (fe_deficit_o),
      .credit_i       (credit),
      .fe_credit_i    (fe_credit),
      .pick_i         (pick_i),
      .charge_valid_i (charge_valid_i),
      .grant_valid_o  (grant_valid_o),
      .grant_queue_o  (grant_queue_o),
      .round_o        (round_q)
  );

`ifndef SYNTHESIS
  // the engine charge has held since before the limit sums that use it
  logic [CYCLE_W-1:0] charge_cycles_seen_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_cycles_seen_q <= '{default: '0};
    end else begin
      charge_cycles_seen_q <= '{charge_cycles_i, charge_cycles_seen_q[0]};
    end
  end

  `GDR_ASSERT(
      charge_settled,
      charge_valid_i |-> ((charge_cycles_i == charge_cycles_seen_q[0]) && (charge_cycles_i == charge_cycles_seen_q[1])))
`endif

  `GDR_ASSERT(charge_known, charge_valid_i |-> !$isunknown({charge_queue_i, charge_cycles_i}))

endmodule
