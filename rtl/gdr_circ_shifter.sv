`include "gdr_assert.svh"

module gdr_circ_shifter #(
    parameter int unsigned LANES  = 384,
    parameter int unsigned WIDTH  = 8,
    // latency in cycles, with the registers spread evenly over the shift levels
    parameter int unsigned STAGES = 2
) (
    input  logic                     clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     valid_i,
    input  logic [gdr_pkg::ZC_W-1:0] zc_i,
    input  logic [gdr_pkg::ZC_W-1:0] shift_i,
    input  logic [  LANES*WIDTH-1:0] data_i,
    output logic                     valid_o,
    output logic [  LANES*WIDTH-1:0] data_o
);

  // the wrap amount zc - shift reaches LANES, so the levels cover LANES + 1
  localparam int unsigned LEVELS = $clog2(LANES + 1);
  localparam int unsigned DATA_W = LANES * WIDTH;
  localparam logic [gdr_pkg::ZC_W-1:0] LANES_ZC = gdr_pkg::ZC_W'(LANES);

  function automatic bit stage_ends(int unsigned level);
    return level + 1 < LEVELS && (level + 1) * STAGES / LEVELS != level * STAGES / LEVELS;
  endfunction

  // pipeline nodes, node k feeds level k
  logic [DATA_W-1:0] direct[LEVELS+1];
  logic [DATA_W-1:0] wrapped[LEVELS+1];
  logic [LEVELS-1:0] shift_amount[LEVELS+1];
  logic [LEVELS-1:0] wrap_amount[LEVELS+1];
  logic [gdr_pkg::ZC_W-1:0] zc[LEVELS+1];
  logic valid[LEVELS+1];

  logic [DATA_W-1:0] out_data_d;
  logic [DATA_W-1:0] out_data_q;
  logic out_valid_q;

  // split the rotation
  // lanes below zc - shift come from lane l + shift, the rest wrap to lane l + shift - zc.
  // a shift equal to zc leaves nothing in the direct part, so it acts as a shift of zero
  assign direct[0] = data_i;
  assign wrapped[0] = data_i;
  assign shift_amount[0] = shift_i[LEVELS-1:0];
  assign wrap_amount[0] = LEVELS'(zc_i - shift_i);
  assign zc[0] = zc_i;
  assign valid[0] = valid_i;

  // log shifter levels
  for (genvar k = 0; k < LEVELS; k++) begin : g_level
    logic [DATA_W-1:0] direct_next;
    logic [DATA_W-1:0] wrapped_next;

    assign direct_next  = shift_amount[k][k] ? direct[k] >> (WIDTH << k) : direct[k];
    assign wrapped_next = wrap_amount[k][k] ? wrapped[k] << (WIDTH << k) : wrapped[k];

    if (stage_ends(k)) begin : g_reg
      logic [DATA_W-1:0] direct_q;
      logic [DATA_W-1:0] wrapped_q;
      logic [LEVELS-1:0] shift_amount_q;
      logic [LEVELS-1:0] wrap_amount_q;
      logic [gdr_pkg::ZC_W-1:0] zc_q;
      logic valid_q;

      always_ff @(posedge clk_i) begin
        direct_q <= direct_next;
        wrapped_q <= wrapped_next;
        shift_amount_q <= shift_amount[k];
        wrap_amount_q <= wrap_amount[k];
        zc_q <= zc[k];
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= valid[k];
        end
      end

      assign direct[k+1] = direct_q;
      assign wrapped[k+1] = wrapped_q;
      assign shift_amount[k+1] = shift_amount_q;
      assign wrap_amount[k+1] = wrap_amount_q;
      assign zc[k+1] = zc_q;
      assign valid[k+1] = valid_q;
    end else begin : g_comb
      assign direct[k+1] = direct_next;
      assign wrapped[k+1] = wrapped_next;
      assign shift_amount[k+1] = shift_amount[k];
      assign wrap_amount[k+1] = wrap_amount[k];
      assign zc[k+1] = zc[k];
      assign valid[k+1] = valid[k];
    end
  end

  // merge and mask
  always_comb begin
    out_data_d = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (gdr_pkg::ZC_W'(lane) < zc[LEVELS]) begin
        if (LEVELS'(lane) < wrap_amount[LEVELS]) begin
          out_data_d[lane*WIDTH+:WIDTH] = direct[LEVELS][lane*WIDTH+:WIDTH];
        end else begin
          out_data_d[lane*WIDTH+:WIDTH] = wrapped[LEVELS][lane*WIDTH+:WIDTH];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= out_data_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= valid[LEVELS];
    end
  end

  assign valid_o = out_valid_q;
  assign data_o  = out_data_q;

  // parameter checks
  if (STAGES < 1 || STAGES > LEVELS) begin : g_stages_check
    $error("STAGES must be between 1 and %0d", LEVELS);
  end
  if (LANES > gdr_pkg::LANES_MAX) begin : g_lanes_check
    $error("LANES must not exceed LANES_MAX");
  end

  `GDR_ASSERT_KNOWN(a_valid_known, valid_i)
  `GDR_ASSERT(a_zc_range, valid_i |-> zc_i != '0 && zc_i <= LANES_ZC)
  `GDR_ASSERT(a_shift_range, valid_i |-> shift_i <= zc_i)

endmodule
