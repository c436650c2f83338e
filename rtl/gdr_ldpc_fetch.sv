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

  localparam int unsigned STEPS = 8;
  localparam int unsigned STEPS_PER_STAGE = 4;
  localparam int unsigned USED_W = $clog2(ENG_SLOTS + 1);

  typedef enum logic [1:0] {
    FETCH_IDLE = 2'd0,
    FETCH_SCAN = 2'd1,
    FETCH_RUN  = 2'd2
  } fetch_state_e;

  fetch_state_e state_q;
  fetch_state_e state_d;

  logic [MAX_ROWS-1:0] active_rows_q;
  logic [MAX_ROWS-1:0] active_rows_d;
  logic [LAYER_W-1:0] first_position_q;
  logic [LAYER_W-1:0] last_position_q;

  logic [LAYER_W-1:0] position_q;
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
  logic [LAYER_W-1:0] lowest_position;
  logic [LAYER_W-1:0] highest_position;
  logic [LAYER_W-1:0] next_position;
  logic next_found;
  logic [LAYER_W-1:0] load_position;
  logic [ITER_W-1:0] load_iter;
  logic [LAYER_W-1:0] load_row;

  // active rows in layer order
  always_comb begin
    active_rows_d = '0;
    for (int unsigned position = 0; position < MAX_ROWS; position++) begin
      if ((bg_i == BG1) || (position < BG2_ROWS)) begin
        active_rows_d[position] = gdr_bg_pkg::gdr_layer_order(bg_i, LAYER_W'(position)) < layers_i;
      end
    end
  end

  // isolate the lowest set bit, then encode it with or-trees
  function automatic logic [LAYER_W-1:0] lowest_set(input logic [MAX_ROWS-1:0] flags);
    logic [MAX_ROWS-1:0] isolated;
    logic [MAX_ROWS-1:0] weight;
    logic [ LAYER_W-1:0] found;
    isolated = flags & (~flags + 1'b1);
    for (int unsigned index = 0; index < LAYER_W; index++) begin
      for (int unsigned position = 0; position < MAX_ROWS; position++) begin
        weight[position] = ((position >> index) & 1) != 0;
      end
      found[index] = |(isolated & weight);
    end
    return found;
  endfunction

  logic [MAX_ROWS-1:0] reversed_rows;
  logic [MAX_ROWS-1:0] later_rows;

  always_comb begin
    for (int unsigned position = 0; position < MAX_ROWS; position++) begin
      reversed_rows[position] = active_rows_q[MAX_ROWS-1-position];
      later_rows[position] = active_rows_q[position] && (LAYER_W'(position) > position_q);
    end
  end

  assign lowest_position = lowest_set(active_rows_q);
  assign highest_position = LAYER_W'(MAX_ROWS - 1) - lowest_set(reversed_rows);
  assign next_position = lowest_set(later_rows);
  assign next_found = (later_rows != '0);

  // next row to expand
  assign row_done = (32'(pos_q) + 1 == 32'(degree_q));
  assign last_layer = (iter_q == iter_limit_i) && (position_q == last_position_q);
  assign issue = (state_q == FETCH_RUN) && !halt_i && ((pos_q != '0) || (32'(used_q) < ENG_SLOTS));

  always_comb begin
    if (state_q == FETCH_SCAN) begin
      load_position = lowest_position;
      load_iter = ITER_W'(1);
    end else if (next_found) begin
      load_position = next_position;
      load_iter = iter_q;
    end else begin
      load_position = first_position_q;
      load_iter = iter_q + 1'b1;
    end
  end

  assign load_row = gdr_bg_pkg::gdr_layer_order(bg_i, load_position);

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
      first_position_q <= '0;
      last_position_q <= '0;
      position_q <= '0;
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
        first_position_q <= lowest_position;
        last_position_q  <= highest_position;
      end
      if ((state_q == FETCH_SCAN) || (issue && row_done)) begin
        position_q <= load_position;
        iter_q <= load_iter;
        row_q <= load_row;
        degree_q <= gdr_bg_pkg::gdr_row_degree(bg_i, load_row);
        edge_q <= gdr_bg_pkg::gdr_row_first_edge(bg_i, load_row);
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

  // shift modulo zc by restoring subtraction, four steps per stage
  gdr_ldpc_edge_t stage_edge_q[3];
  logic stage_valid_q[3];
  logic [SHIFT_W-1:0] high_steps;
  logic [SHIFT_W-1:0] low_steps;

  always_comb begin
    high_steps = stage_edge_q[0].shift;
    for (int step = STEPS - 1; step >= int'(STEPS - STEPS_PER_STAGE); step--) begin
      if ((high_steps >> step) >= SHIFT_W'(zc_i)) begin
        high_steps = high_steps - SHIFT_W'(zc_i << step);
      end
    end
    low_steps = stage_edge_q[1].shift;
    for (int step = STEPS_PER_STAGE - 1; step >= 0; step--) begin
      if ((low_steps >> step) >= SHIFT_W'(zc_i)) begin
        low_steps = low_steps - SHIFT_W'(zc_i << step);
      end
    end
  end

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

  `GDR_ASSERT(a_slots_in_range, 32'(used_q) <= ENG_SLOTS)
  `GDR_ASSERT(a_no_free_when_empty, slot_free_i |-> (used_q != '0))
  `GDR_ASSERT(a_shift_reduced, edge_valid_o |-> (edge_o.shift < SHIFT_W'(zc_i)))
  `GDR_ASSERT(a_layers_known, start_i |-> (layers_i >= LAYER_W'(CORE_PARITY_COLS)))

endmodule
