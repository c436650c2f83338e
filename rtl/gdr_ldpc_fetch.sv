`include "gdr_assert.svh"

module gdr_ldpc_fetch
  import gdr_pkg::*;
  import gdr_ldpc_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         start_i,
    input  gdr_bg_e                      bg_i,
    input  logic           [  ILS_W-1:0] ils_i,
    input  logic           [   ZC_W-1:0] zc_i,
    input  logic           [LAYER_W-1:0] layers_i,
    input  logic           [ ITER_W-1:0] iter_limit_i,
    input  logic                         halt_i,
    input  logic                         slot_free_i,
    output logic                         edge_valid_o,
    output gdr_ldpc_edge_t               edge_o
);

  localparam int unsigned STEPS_PER_STAGE = 4;
  localparam int unsigned QUOTIENT_MAX = (1 << STEPS_PER_STAGE) - 1;
  localparam int unsigned MULTIPLE_W = SHIFT_W + STEPS_PER_STAGE;
  localparam int unsigned USED_W = $clog2(ENG_SLOTS + 1);

  typedef enum logic [1:0] {
    FETCH_IDLE = 2'd0,
    FETCH_SCAN = 2'd1,
    FETCH_RUN  = 2'd2
  } fetch_state_e;

  fetch_state_e state_q;
  fetch_state_e state_d;

  typedef struct packed {
    logic [LAYER_W-1:0] position;
    logic [LAYER_W-1:0] row;
    logic [DEG_W-1:0]   degree;
    logic [EDGE_W-1:0]  first_edge;
  } layer_entry_t;

  logic [MAX_ROWS-1:0] active_rows_q;
  logic [MAX_ROWS-1:0] active_rows_d;

  logic [LAYER_W-1:0] position_q;
  logic [MAX_ROWS-1:0] after_q;
  logic [LAYER_W-1:0] row_q;
  logic [DEG_W-1:0] degree_q;
  logic [EDGE_W-1:0] edge_q;
  logic [POS_W-1:0] pos_q;
  logic [ITER_W-1:0] iter_q;
  logic [ENG_SLOT_W-1:0] slot_q;
  logic [ENG_SLOT_W-1:0] tail_q;
  logic [USED_W-1:0] used_q;

  logic issue;
  logic row_done;
  logic last_layer;
  logic load;

  // active rows in layer order
  always_comb begin
    active_rows_d = '0;
    for (int unsigned position = 0; position < MAX_ROWS; position++) begin
      if ((bg_i == BG1) || (position < BG2_ROWS)) begin
        active_rows_d[position] = gdr_bg_pkg::gdr_layer_order(bg_i, LAYER_W'(position)) < layers_i;
      end
    end
  end

  // the flags below each position are ORed by a doubling prefix
  function automatic logic [MAX_ROWS-1:0] below_set(input logic [MAX_ROWS-1:0] flags);
    logic [MAX_ROWS-1:0] below;
    below = flags << 1;
    for (int unsigned step = 1; step < MAX_ROWS; step = step * 2) begin
      below = below | (below << step);
    end
    return below;
  endfunction

  // Row, degree and first edge are taken straight from a one-hot position by or-trees over
  // constant tables, so the layer order and the row tables are never looked up in series.
  function automatic layer_entry_t entry_at(input gdr_bg_e bg, input logic [MAX_ROWS-1:0] onehot);
    layer_entry_t entry;
    layer_entry_t value;
    entry = '0;
    for (int unsigned position = 0; position < MAX_ROWS; position++) begin
      value = '0;
      value.position = LAYER_W'(position);
      if (bg == BG1) begin
        value.row = gdr_bg_pkg::BG1_LAYER_ORDER[position];
        value.degree = DEG_W'(gdr_bg_pkg::BG1_ROW_DEGREE[value.row]);
        value.first_edge = gdr_bg_pkg::BG1_ROW_FIRST_EDGE[value.row];
      end else if (position < BG2_ROWS) begin
        value.row = gdr_bg_pkg::BG2_LAYER_ORDER[position];
        value.degree = DEG_W'(gdr_bg_pkg::BG2_ROW_DEGREE[value.row]);
        value.first_edge = gdr_bg_pkg::BG2_ROW_FIRST_EDGE[value.row];
      end
      entry = entry | ({$bits(layer_entry_t) {onehot[position]}} & value);
    end
    return entry;
  endfunction

  // first and last active positions, loaded while scanning
  logic [MAX_ROWS-1:0] first_below;
  logic [MAX_ROWS-1:0] reversed_rows;
  logic [MAX_ROWS-1:0] last_below;
  layer_entry_t first_entry;
  layer_entry_t first_entry_q;
  logic [MAX_ROWS-1:0] first_after_q;
  logic [LAYER_W-1:0] last_position_q;
  logic [LAYER_W-1:0] last_position;

  always_comb begin
    for (int unsigned position = 0; position < MAX_ROWS; position++) begin
      reversed_rows[position] = active_rows_q[MAX_ROWS-1-position];
    end
    first_below = below_set(active_rows_q);
    last_below = below_set(reversed_rows);
    first_entry = entry_at(bg_i, active_rows_q & ~first_below);
    last_position = '0;
    for (int unsigned position = 0; position < MAX_ROWS; position++) begin
      if (reversed_rows[position] && !last_below[position]) begin
        last_position = last_position | LAYER_W'(MAX_ROWS - 1 - position);
      end
    end
  end

  // The next layer is prepared in the cycle after a row is loaded and held in registers. A row
  // has at least three edges, so the prepared layer is ready before the row is done.
  logic [MAX_ROWS-1:0] later_rows;
  logic [MAX_ROWS-1:0] later_below;
  logic next_found;
  layer_entry_t next_entry;
  layer_entry_t next_entry_q;
  logic [MAX_ROWS-1:0] next_after_q;
  logic next_wrap_q;
  logic next_ready_q;

  assign later_rows  = active_rows_q & after_q;
  assign later_below = below_set(later_rows);
  assign next_found  = (later_rows != '0);
  assign next_entry  = entry_at(bg_i, later_rows & ~later_below);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_entry_q <= '0;
      next_after_q <= '0;
      next_wrap_q  <= 1'b0;
      next_ready_q <= 1'b0;
    end else begin
      next_entry_q <= next_found ? next_entry : first_entry_q;
      next_after_q <= next_found ? later_below : first_after_q;
      next_wrap_q  <= !next_found;
      next_ready_q <= !load;
    end
  end

  // next row to expand
  assign row_done = (32'(pos_q) + 1 == 32'(degree_q));
  assign last_layer = (iter_q == iter_limit_i) && (position_q == last_position_q);
  assign issue = (state_q == FETCH_RUN) && !halt_i && ((pos_q != '0) || (32'(used_q) < ENG_SLOTS));
  assign load = (state_q == FETCH_SCAN) || (issue && row_done);

  always_comb begin
    state_d = state_q;
    if (halt_i) begin
      state_d = FETCH_IDLE;
    end else if (state_q == FETCH_SCAN) begin
      state_d = FETCH_RUN;
    end else if (issue && row_done && last_layer) begin
      state_d = FETCH_IDLE;
    end
    if (start_i) begin
      state_d = FETCH_SCAN;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FETCH_IDLE;
      active_rows_q <= '0;
      first_entry_q <= '0;
      first_after_q <= '0;
      last_position_q <= '0;
      position_q <= '0;
      after_q <= '0;
      row_q <= '0;
      degree_q <= '0;
      edge_q <= '0;
      pos_q <= '0;
      iter_q <= '0;
      slot_q <= '0;
    end else begin
      state_q <= state_d;
      if (start_i) begin
        active_rows_q <= active_rows_d;
      end
      if (state_q == FETCH_SCAN) begin
        first_entry_q <= first_entry;
        first_after_q <= first_below;
        last_position_q <= last_position;
        position_q <= first_entry.position;
        after_q <= first_below;
        row_q <= first_entry.row;
        degree_q <= first_entry.degree;
        edge_q <= first_entry.first_edge;
        iter_q <= ITER_W'(1);
        pos_q <= '0;
      end else if (issue && row_done) begin
        position_q <= next_entry_q.position;
        after_q <= next_after_q;
        row_q <= next_entry_q.row;
        degree_q <= next_entry_q.degree;
        edge_q <= next_entry_q.first_edge;
        iter_q <= iter_q + ITER_W'(next_wrap_q);
        pos_q <= '0;
      end else if (issue) begin
        edge_q <= edge_q + 1'b1;
        pos_q  <= pos_q + 1'b1;
      end
      if (issue && (pos_q == '0)) begin
        slot_q <= tail_q;
      end
    end
  end

  // layer slot accounting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      used_q <= '0;
    end else if (start_i) begin
      tail_q <= '0;
      used_q <= '0;
    end else begin
      if (issue && (pos_q == '0)) begin
        tail_q <= tail_q + 1'b1;
      end
      case ({
        issue && (pos_q == '0), slot_free_i
      })
        2'b10:   used_q <= used_q + 1'b1;
        2'b01:   used_q <= used_q - 1'b1;
        default: used_q <= used_q;
      endcase
    end
  end

  // table lookup
  logic [  COL_W-1:0] rom_col;
  logic [SHIFT_W-1:0] rom_shift;

  gdr_bg_rom u_bg_rom (
      .bg_i   (bg_i),
      .ils_i  (ils_i),
      .edge_i (edge_q),
      .col_o  (rom_col),
      .shift_o(rom_shift)
  );

  // shift modulo zc, four quotient bits per stage
  gdr_ldpc_edge_t stage_edge_q[3];
  logic stage_valid_q[3];
  logic [SHIFT_W-1:0] high_steps;
  logic [SHIFT_W-1:0] low_steps;

  // Each stage compares against all fifteen multiples of zc at once instead of subtracting in
  // series. The multiples are registered from the job, which is loaded three cycles before the
  // first edge reaches the first stage.
  logic [QUOTIENT_MAX:0][MULTIPLE_W-1:0] multiple_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned factor = 0; factor <= QUOTIENT_MAX; factor++) begin
      multiple_q[factor] <= MULTIPLE_W'(factor) * MULTIPLE_W'(zc_i);
    end
  end

  function automatic logic [SHIFT_W-1:0] reduce_step(
      input logic [SHIFT_W-1:0] value, input logic [QUOTIENT_MAX:0][MULTIPLE_W-1:0] multiple);
    logic [QUOTIENT_MAX+1:0] fits;
    logic [SHIFT_W-1:0] rest;
    fits = '0;
    for (int unsigned factor = 0; factor <= QUOTIENT_MAX; factor++) begin
      fits[factor] = MULTIPLE_W'(value) >= multiple[factor];
    end
    rest = '0;
    for (int unsigned factor = 0; factor <= QUOTIENT_MAX; factor++) begin
      if (fits[factor] && !fits[factor+1]) begin
        rest = rest | SHIFT_W'(MULTIPLE_W'(value) - multiple[factor]);
      end
    end
    return rest;
  endfunction

  logic [SHIFT_W-STEPS_PER_STAGE-1:0] high_part;

  assign high_part = (SHIFT_W - STEPS_PER_STAGE)'(reduce_step(
      stage_edge_q[0].shift >> STEPS_PER_STAGE, multiple_q
  ));
  assign high_steps = {
    high_part[SHIFT_W-STEPS_PER_STAGE-1:0], stage_edge_q[0].shift[STEPS_PER_STAGE-1:0]
  };
  assign low_steps = reduce_step(stage_edge_q[1].shift, multiple_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < 3; stage++) begin
        stage_valid_q[stage] <= 1'b0;
      end
    end else begin
      stage_valid_q[0] <= issue && !start_i;
      stage_valid_q[1] <= stage_valid_q[0] && !halt_i && !start_i;
      stage_valid_q[2] <= stage_valid_q[1] && !halt_i && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    stage_edge_q[0].slot <= (pos_q == '0) ? tail_q : slot_q;
    stage_edge_q[0].pos <= pos_q;
    stage_edge_q[0].first <= (pos_q == '0);
    stage_edge_q[0].row <= row_q;
    stage_edge_q[0].degree <= degree_q;
    stage_edge_q[0].iter <= iter_q;
    stage_edge_q[0].last_layer <= last_layer;
    stage_edge_q[0].col <= rom_col;
    stage_edge_q[0].shift <= rom_shift;
    stage_edge_q[1] <= stage_edge_q[0];
    stage_edge_q[1].shift <= high_steps;
    stage_edge_q[2] <= stage_edge_q[1];
    stage_edge_q[2].shift <= low_steps;
  end

  assign edge_valid_o = stage_valid_q[2];
  assign edge_o = stage_edge_q[2];

`ifndef SYNTHESIS
  logic [LAYER_W-1:0] expected_position;

  always_comb begin
    expected_position = first_entry_q.position;
    for (int position = MAX_ROWS - 1; position >= 0; position--) begin
      if (active_rows_q[position] && (LAYER_W'(position) > position_q)) begin
        expected_position = LAYER_W'(position);
      end
    end
  end

  `GDR_ASSERT(a_next_ready, (issue && row_done) |-> next_ready_q)
  `GDR_ASSERT(a_next_position, (issue && row_done) |-> (next_entry_q.position == expected_position))
  logic [MULTIPLE_W-1:0] high_limit;
  logic high_ok;

  assign high_limit = MULTIPLE_W'(zc_i) << STEPS_PER_STAGE;
  assign high_ok = (MULTIPLE_W'(high_steps) < high_limit) &&
      ((high_steps % SHIFT_W'(zc_i)) == (stage_edge_q[0].shift % SHIFT_W'(zc_i)));

  `GDR_ASSERT(a_high_steps, stage_valid_q[0] |-> high_ok)
  `GDR_ASSERT(a_low_steps,
              stage_valid_q[1] |-> (low_steps == (stage_edge_q[1].shift % SHIFT_W'(zc_i))))
`endif

  `GDR_ASSERT(a_slots_in_range, 32'(used_q) <= ENG_SLOTS)
  `GDR_ASSERT(a_no_free_when_empty, slot_free_i |-> (used_q != '0))
  `GDR_ASSERT(a_shift_reduced, edge_valid_o |-> (edge_o.shift < SHIFT_W'(zc_i)))
  `GDR_ASSERT(a_layers_known, start_i |-> (layers_i >= LAYER_W'(CORE_PARITY_COLS)))

endmodule
