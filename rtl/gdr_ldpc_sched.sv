`include "gdr_assert.svh"

module gdr_ldpc_sched
  import gdr_pkg::*;
  import gdr_ldpc_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  logic                             et_en_i,
    input  logic            [   LAYER_W-1:0] layers_i,
    // layer edges from the fetcher
    input  logic                             edge_valid_i,
    input  gdr_ldpc_edge_t                   edge_i,
    output logic                             slot_free_o,
    output logic                             halt_o,
    // posterior read and write-back issue
    output logic                             rd_valid_o,
    output gdr_ldpc_read_t                   rd_o,
    output logic            [     COL_W-1:0] rd_col_o,
    output logic            [   SHIFT_W-1:0] rd_shift_o,
    output logic                             wr_valid_o,
    output gdr_ldpc_write_t                  wr_o,
    // layer results from the lanes
    input  logic                             parity_valid_i,
    input  logic            [ENG_SLOT_W-1:0] parity_slot_i,
    input  logic                             parity_fail_i,
    input  logic                             change_valid_i,
    input  logic            [ENG_SLOT_W-1:0] change_slot_i,
    input  logic                             change_i,
    // end of decoding
    output logic                             finish_o,
    output logic            [    ITER_W-1:0] finish_iter_o,
    output logic                             converged_o
);

  localparam int unsigned DEGREE_MAX = MAX_ROW_DEGREE;
  localparam int unsigned CLEAN_W = LAYER_W + 1;
  localparam int unsigned CLASS_COLS = 3 * MAX_COLS;

  // The flags below each position are ORed by a doubling prefix. Written as ~flags + 1 the carry
  // was mapped as a chain of gates.
  function automatic logic [CLASS_COLS-1:0] below_class(input logic [CLASS_COLS-1:0] flags);
    logic [CLASS_COLS-1:0] below;
    below = flags << 1;
    for (int unsigned step = 1; step < CLASS_COLS; step = step * 2) begin
      below = below | (below << step);
    end
    return below;
  endfunction

  function automatic logic [COL_W-1:0] encode_col(input logic [MAX_COLS-1:0] onehot);
    logic [MAX_COLS-1:0] weight;
    logic [COL_W-1:0] found;
    for (int unsigned index = 0; index < COL_W; index++) begin
      for (int unsigned col = 0; col < MAX_COLS; col++) begin
        weight[col] = ((col >> index) & 1) != 0;
      end
      found[index] = |(onehot & weight);
    end
    return found;
  endfunction

  // a layer may overtake older unresolved layers only while none of them can stop the job
  function automatic logic may_overtake(
      input logic [ENG_SLOT_W-1:0] slot, input logic [ENG_SLOT_W-1:0] head,
      input logic [CLEAN_W-1:0] clean, input logic et_en, input logic [LAYER_W-1:0] layers);
    logic [ENG_SLOT_W-1:0] older;
    older = slot - head;
    return !et_en || (older == '0) || (32'(clean) + 32'(older) < 32'(layers));
  endfunction

  function automatic logic [POS_W-1:0] encode_pos(input logic [DEGREE_MAX-1:0] onehot);
    logic [DEGREE_MAX-1:0] weight;
    logic [POS_W-1:0] found;
    for (int unsigned index = 0; index < POS_W; index++) begin
      for (int unsigned pos = 0; pos < DEGREE_MAX; pos++) begin
        weight[pos] = ((pos >> index) & 1) != 0;
      end
      found[index] = |(onehot & weight);
    end
    return found;
  endfunction

  // layer slots
  logic [ENG_SLOTS-1:0] alloc_q;
  logic [LAYER_W-1:0] row_q[ENG_SLOTS];
  logic [DEG_W-1:0] degree_q[ENG_SLOTS];
  logic [ITER_W-1:0] iter_q[ENG_SLOTS];
  logic [ENG_SLOTS-1:0] last_layer_q;
  logic [DEGREE_MAX-1:0] edge_ok_q[ENG_SLOTS];
  logic [COL_W-1:0] edge_col_q[ENG_SLOTS][DEGREE_MAX];
  logic [SHIFT_W-1:0] edge_shift_q[ENG_SLOTS][DEGREE_MAX];
  logic [DEGREE_MAX-1:0] read_q[ENG_SLOTS];
  logic [DEG_W-1:0] reads_q[ENG_SLOTS];
  logic [ENG_SLOTS-1:0] write_ok_q;
  logic [DEG_W-1:0] writes_done_q[ENG_SLOTS];
  logic [ENG_SLOTS-1:0] changed_q;
  logic [ENG_SLOTS-1:0] parity_known_q;
  logic [ENG_SLOTS-1:0] parity_fail_q;

  logic [ENG_SLOT_W-1:0] head_q;
  logic [ENG_SLOT_W-1:0] read_slot_q;

  // column scoreboard, and its copy per edge for the read select
  logic [MAX_COLS-1:0] pending_q;
  logic [ENG_SLOTS-1:0] pending_owner_q[MAX_COLS];
  logic [ENG_SLOT_W-1:0] pending_slot_q[MAX_COLS];
  logic [POS_W-1:0] pending_pos_q[MAX_COLS];
  logic [MAX_COLS-1:0] wanted_q;
  logic [DEGREE_MAX-1:0] blocked_q[ENG_SLOTS];
  logic [DEGREE_MAX-1:0] blocked[ENG_SLOTS];
  logic new_edge_blocked;

  // write-back issue registers
  logic [ENG_SLOT_W-1:0] write_slot_q;
  logic [POS_W-1:0] write_pos_q;
  logic [COL_W-1:0] write_col_q;

  // early termination
  logic [CLEAN_W-1:0] clean_q;
  logic stop_q;
  logic finished_q;

  // read-done to write-enable delay, matching the lane pipeline
  logic last_read_d1_q;
  logic last_read_d2_q;
  logic [ENG_SLOT_W-1:0] last_read_slot_d1_q;
  logic [ENG_SLOT_W-1:0] last_read_slot_d2_q;

  // read select
  logic [DEGREE_MAX-1:0] read_candidates;
  logic [DEGREE_MAX-1:0] read_pick;
  logic read_fire;
  logic [POS_W-1:0] read_pos;
  logic [COL_W-1:0] read_col;
  logic [SHIFT_W-1:0] read_shift;
  logic read_last;
  logic [ENG_SLOT_W-1:0] cur;

  assign cur = read_slot_q;

  // The scoreboard marks a read column pending one cycle late, from the issue registers, and
  // every edge keeps a blocked bit that folds in the last issued read and write-back. The pick
  // then reads one bit per position and sees exactly the pending state of the cycle.
  always_comb begin
    for (int unsigned slot = 0; slot < ENG_SLOTS; slot++) begin
      for (int unsigned pos = 0; pos < DEGREE_MAX; pos++) begin
        blocked[slot][pos] = (blocked_q[slot][pos] ||
            (rd_valid_o && (edge_col_q[slot][pos] == rd_col_o))) &&
            !(wr_valid_o && (edge_col_q[slot][pos] == write_col_q));
      end
    end
  end

  assign new_edge_blocked = pending_q[edge_i.col] || (rd_valid_o && (rd_col_o == edge_i.col));

  assign read_candidates = {DEGREE_MAX{alloc_q[cur]}} & edge_ok_q[cur] & ~read_q[cur] &
      ~blocked[cur];
  assign read_pick = read_candidates & (~read_candidates + 1'b1);
  assign read_pos = encode_pos(read_pick);

  always_comb begin
    read_col   = '0;
    read_shift = '0;
    for (int unsigned pos = 0; pos < DEGREE_MAX; pos++) begin
      read_col   = read_col | ({COL_W{read_pick[pos]}} & edge_col_q[cur][pos]);
      read_shift = read_shift | ({SHIFT_W{read_pick[pos]}} & edge_shift_q[cur][pos]);
    end
  end

  assign read_fire = (read_candidates != '0) && !stop_q && !finished_q;
  assign read_last = (32'(reads_q[cur]) + 1 == 32'(degree_q[cur]));

  // layer resolution in order
  logic resolve;
  logic resolve_clean;
  logic [CLEAN_W-1:0] clean_next;
  logic stop_next;

  assign resolve = alloc_q[head_q] && parity_known_q[head_q] &&
      (writes_done_q[head_q] == degree_q[head_q]) && !stop_q && !finished_q;
  assign resolve_clean = !parity_fail_q[head_q] && !changed_q[head_q];
  assign clean_next = !resolve_clean ? '0 :
      ((32'(clean_q) >= 32'(layers_i)) ? clean_q : clean_q + 1'b1);
  assign stop_next = et_en_i && (32'(clean_next) >= 32'(layers_i));

  // next pointer and termination state
  logic [ENG_SLOT_W-1:0] head_d;
  logic [CLEAN_W-1:0] clean_d;
  logic stop_d;
  logic [ENG_SLOTS-1:0] write_ok_d;

  always_comb begin
    head_d  = head_q;
    clean_d = clean_q;
    stop_d  = stop_q;
    if (resolve) begin
      head_d  = head_q + 1'b1;
      clean_d = clean_next;
      if (stop_next || last_layer_q[head_q]) begin
        stop_d = stop_next;
      end
    end
    if (start_i) begin
      head_d  = '0;
      clean_d = '0;
      stop_d  = 1'b0;
    end
  end

  always_comb begin
    write_ok_d = write_ok_q;
    if (resolve) begin
      write_ok_d[head_q] = 1'b0;
    end
    if (last_read_d2_q) begin
      write_ok_d[last_read_slot_d2_q] = 1'b1;
    end
    if (start_i) begin
      write_ok_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ok_q <= '0;
    end else begin
      write_ok_q <= write_ok_d;
    end
  end

  // Slot permissions of the next cycle for each outcome of the head layer: no resolve, a clean
  // resolve and a failing resolve. resolve and resolve_clean arrive late, so they only choose
  // between the column classes formed from these.
  localparam int unsigned OUTCOMES = 3;
  localparam int unsigned HOLD = 0;
  localparam int unsigned CLEAN = 1;
  localparam int unsigned DIRTY = 2;

  logic [ENG_SLOTS-1:0] write_ok_held;
  logic [ENG_SLOTS-1:0] write_ok_resolved;
  logic [CLEAN_W-1:0] clean_count;
  logic stop_if_clean;
  logic stop_if_dirty;
  logic [ENG_SLOTS-1:0] outcome_ok[OUTCOMES];
  logic [ENG_SLOTS-1:0] outcome_head[OUTCOMES];

  assign clean_count   = (32'(clean_q) >= 32'(layers_i)) ? clean_q : clean_q + 1'b1;
  assign stop_if_clean = et_en_i && (32'(clean_count) >= 32'(layers_i));
  assign stop_if_dirty = et_en_i && (layers_i == '0);

  always_comb begin
    write_ok_held = write_ok_q;
    if (last_read_d2_q) begin
      write_ok_held[last_read_slot_d2_q] = 1'b1;
    end
    write_ok_resolved = write_ok_held & ~(ENG_SLOTS'(1) << head_q);
    if (last_read_d2_q) begin
      write_ok_resolved[last_read_slot_d2_q] = 1'b1;
    end
    for (int unsigned slot = 0; slot < ENG_SLOTS; slot++) begin
      outcome_ok[HOLD][slot] = write_ok_held[slot] && !stop_q &&
          may_overtake(ENG_SLOT_W'(slot), head_q, clean_q, et_en_i, layers_i);
      outcome_ok[CLEAN][slot] = write_ok_resolved[slot] && !stop_if_clean &&
          may_overtake(ENG_SLOT_W'(slot), head_q + 1'b1, clean_count, et_en_i, layers_i);
      outcome_ok[DIRTY][slot] = write_ok_resolved[slot] && !stop_if_dirty &&
          may_overtake(ENG_SLOT_W'(slot), head_q + 1'b1, '0, et_en_i, layers_i);
    end
    outcome_head[HOLD]  = outcome_ok[HOLD] & (ENG_SLOTS'(1) << head_q);
    outcome_head[CLEAN] = outcome_ok[CLEAN] & (ENG_SLOTS'(1) << (head_q + 1'b1));
    outcome_head[DIRTY] = outcome_ok[DIRTY] & (ENG_SLOTS'(1) << (head_q + 1'b1));
  end

  // The classes of the write select are registered per column from the next state of the
  // scoreboard and the permissions, leaving out the column picked in this cycle. The select
  // masks them with its own last pick, so it starts at flip-flops with a fanout of one column.
  // et_en_i and layers_i hold from the cycle after start_i, which clears every permission.
  logic [MAX_COLS-1:0] marked;
  logic [MAX_COLS-1:0] outcome_eligible[OUTCOMES];
  logic [MAX_COLS-1:0] outcome_oldest  [OUTCOMES];
  logic [MAX_COLS-1:0] eligible_d;
  logic [MAX_COLS-1:0] oldest_d;
  logic [MAX_COLS-1:0] eligible_q;
  logic [MAX_COLS-1:0] oldest_q;
  logic [MAX_COLS-1:0] write_pick;
  logic [MAX_COLS-1:0] write_pick_q;

  always_comb begin
    for (int unsigned col = 0; col < MAX_COLS; col++) begin
      marked[col] = rd_valid_o && (rd_col_o == COL_W'(col));
      for (int unsigned outcome = 0; outcome < OUTCOMES; outcome++) begin
        if (marked[col]) begin
          outcome_eligible[outcome][col] = outcome_ok[outcome][rd_o.slot];
          outcome_oldest[outcome][col]   = outcome_head[outcome][rd_o.slot];
        end else begin
          outcome_eligible[outcome][col] = pending_q[col] &&
              ((pending_owner_q[col] & outcome_ok[outcome]) != '0);
          outcome_oldest[outcome][col] = pending_q[col] &&
              ((pending_owner_q[col] & outcome_head[outcome]) != '0);
        end
      end
    end
    if (!resolve) begin
      eligible_d = outcome_eligible[HOLD];
      oldest_d   = outcome_oldest[HOLD];
    end else if (resolve_clean) begin
      eligible_d = outcome_eligible[CLEAN];
      oldest_d   = outcome_oldest[CLEAN];
    end else begin
      eligible_d = outcome_eligible[DIRTY];
      oldest_d   = outcome_oldest[DIRTY];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q   <= '0;
      oldest_q     <= '0;
      write_pick_q <= '0;
    end else if (start_i) begin
      eligible_q   <= '0;
      oldest_q     <= '0;
      write_pick_q <= '0;
    end else begin
      eligible_q   <= eligible_d;
      oldest_q     <= oldest_d;
      write_pick_q <= write_pick;
    end
  end

  // write select: columns the reading layer waits for, then the oldest layer, then any
  logic [MAX_COLS-1:0] eligible;
  logic [MAX_COLS-1:0] urgent;
  logic [MAX_COLS-1:0] oldest;
  logic [CLASS_COLS-1:0] classes;
  logic [CLASS_COLS-1:0] class_pick;
  logic write_fire;
  logic [COL_W-1:0] write_col;
  logic [ENG_SLOT_W-1:0] write_slot;
  logic [POS_W-1:0] write_pos;

  assign eligible = eligible_q & ~write_pick_q;
  assign oldest = oldest_q & ~write_pick_q;
  assign urgent = eligible & wanted_q;

  // the three classes side by side, so one lowest-bit search gives the class order as well
  assign classes = {eligible, oldest, urgent};
  assign class_pick = classes & ~below_class(classes);
  assign write_pick = class_pick[0+:MAX_COLS] | class_pick[MAX_COLS+:MAX_COLS] |
      class_pick[2*MAX_COLS+:MAX_COLS];

  assign write_fire = (eligible != '0);
  assign write_col = encode_col(write_pick);

  always_comb begin
    write_slot = '0;
    write_pos  = '0;
    for (int unsigned col = 0; col < MAX_COLS; col++) begin
      write_slot = write_slot | ({ENG_SLOT_W{write_pick[col]}} & pending_slot_q[col]);
      write_pos  = write_pos | ({POS_W{write_pick[col]}} & pending_pos_q[col]);
    end
  end

  // slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= '0;
      last_layer_q <= '0;
      changed_q <= '0;
      parity_known_q <= '0;
      parity_fail_q <= '0;
      for (int unsigned slot = 0; slot < ENG_SLOTS; slot++) begin
        row_q[slot] <= '0;
        degree_q[slot] <= '0;
        iter_q[slot] <= '0;
        edge_ok_q[slot] <= '0;
        read_q[slot] <= '0;
        reads_q[slot] <= '0;
        writes_done_q[slot] <= '0;
      end
    end else if (start_i) begin
      alloc_q <= '0;
      changed_q <= '0;
      parity_known_q <= '0;
      for (int unsigned slot = 0; slot < ENG_SLOTS; slot++) begin
        edge_ok_q[slot] <= '0;
        read_q[slot] <= '0;
        reads_q[slot] <= '0;
        writes_done_q[slot] <= '0;
      end
    end else begin
      if (resolve) begin
        alloc_q[head_q] <= 1'b0;
        changed_q[head_q] <= 1'b0;
        parity_known_q[head_q] <= 1'b0;
        edge_ok_q[head_q] <= '0;
        read_q[head_q] <= '0;
        reads_q[head_q] <= '0;
        writes_done_q[head_q] <= '0;
      end

      if (edge_valid_i && !halt_o) begin
        edge_ok_q[edge_i.slot][edge_i.pos] <= 1'b1;
        if (edge_i.first) begin
          alloc_q[edge_i.slot] <= 1'b1;
          row_q[edge_i.slot] <= edge_i.row;
          degree_q[edge_i.slot] <= edge_i.degree;
          iter_q[edge_i.slot] <= edge_i.iter;
          last_layer_q[edge_i.slot] <= edge_i.last_layer;
        end
      end

      if (read_fire) begin
        read_q[cur]  <= read_q[cur] | read_pick;
        reads_q[cur] <= reads_q[cur] + 1'b1;
      end

      if (change_valid_i) begin
        writes_done_q[change_slot_i] <= writes_done_q[change_slot_i] + 1'b1;
        if (change_i) begin
          changed_q[change_slot_i] <= 1'b1;
        end
      end

      if (parity_valid_i) begin
        parity_known_q[parity_slot_i] <= 1'b1;
        parity_fail_q[parity_slot_i]  <= parity_fail_i;
      end
    end
  end

  // edge table, written once per layer
  always_ff @(posedge clk_i) begin
    if (edge_valid_i) begin
      edge_col_q[edge_i.slot][edge_i.pos]   <= edge_i.col;
      edge_shift_q[edge_i.slot][edge_i.pos] <= edge_i.shift;
    end
  end

  // scoreboard
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      wanted_q  <= '0;
      for (int unsigned col = 0; col < MAX_COLS; col++) begin
        pending_owner_q[col] <= '0;
        pending_slot_q[col]  <= '0;
        pending_pos_q[col]   <= '0;
      end
    end else if (start_i) begin
      pending_q <= '0;
      wanted_q  <= '0;
    end else begin
      pending_q <= pending_q & ~write_pick;
      // a column read in the last cycle cannot be written back yet, so the late mark is safe
      if (rd_valid_o) begin
        pending_q[rd_col_o] <= 1'b1;
        pending_owner_q[rd_col_o] <= ENG_SLOTS'(1) << rd_o.slot;
        pending_slot_q[rd_col_o] <= rd_o.slot;
        pending_pos_q[rd_col_o] <= rd_o.pos;
      end
      wanted_q <= '0;
      for (int unsigned pos = 0; pos < DEGREE_MAX; pos++) begin
        if (alloc_q[cur] && edge_ok_q[cur][pos] && !read_q[cur][pos]) begin
          wanted_q[edge_col_q[cur][pos]] <= 1'b1;
        end
      end
    end
  end

  // blocked bits per edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < ENG_SLOTS; slot++) begin
        blocked_q[slot] <= '0;
      end
    end else if (start_i) begin
      for (int unsigned slot = 0; slot < ENG_SLOTS; slot++) begin
        blocked_q[slot] <= '0;
      end
    end else begin
      blocked_q <= blocked;
      if (edge_valid_i && !halt_o) begin
        blocked_q[edge_i.slot][edge_i.pos] <= new_edge_blocked;
      end
    end
  end

  // pointers and termination
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      read_slot_q <= '0;
      clean_q <= '0;
      stop_q <= 1'b0;
      finished_q <= 1'b0;
      last_read_d1_q <= 1'b0;
      last_read_d2_q <= 1'b0;
      last_read_slot_d1_q <= '0;
      last_read_slot_d2_q <= '0;
      slot_free_o <= 1'b0;
      finish_o <= 1'b0;
      finish_iter_o <= '0;
      converged_o <= 1'b0;
    end else if (start_i) begin
      head_q <= head_d;
      read_slot_q <= '0;
      clean_q <= clean_d;
      stop_q <= stop_d;
      finished_q <= 1'b0;
      last_read_d1_q <= 1'b0;
      last_read_d2_q <= 1'b0;
      slot_free_o <= 1'b0;
      finish_o <= 1'b0;
    end else begin
      last_read_d1_q <= read_fire && read_last;
      last_read_slot_d1_q <= cur;
      last_read_d2_q <= last_read_d1_q;
      last_read_slot_d2_q <= last_read_slot_d1_q;
      if (read_fire && read_last) begin
        read_slot_q <= cur + 1'b1;
      end
      slot_free_o <= resolve;
      finish_o <= 1'b0;
      head_q <= head_d;
      clean_q <= clean_d;
      stop_q <= stop_d;
      if (resolve) begin
        if (stop_next || last_layer_q[head_q]) begin
          finished_q <= 1'b1;
          finish_o <= 1'b1;
          finish_iter_o <= iter_q[head_q];
          converged_o <= (32'(clean_next) >= 32'(layers_i));
        end
      end
    end
  end

  // issue registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_o <= 1'b0;
      wr_valid_o <= 1'b0;
    end else begin
      rd_valid_o <= read_fire && !start_i;
      wr_valid_o <= write_fire && !start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_o.slot <= cur;
    rd_o.pos <= read_pos;
    rd_o.row <= row_q[cur];
    rd_o.first <= (reads_q[cur] == '0);
    rd_o.last <= read_last;
    rd_o.first_iter <= (iter_q[cur] == ITER_W'(1));
    rd_col_o <= read_col;
    rd_shift_o <= read_shift;
    write_slot_q <= write_slot;
    write_pos_q <= write_pos;
    write_col_q <= write_col;
  end

  assign wr_o.slot = write_slot_q;
  assign wr_o.pos = write_pos_q;
  assign wr_o.col = write_col_q;
  assign wr_o.shift = edge_shift_q[write_slot_q][write_pos_q];
  assign halt_o = stop_q || finished_q;

  // scoreboard invariants
`ifndef SYNTHESIS
  logic [MAX_COLS-1:0] busy;
  logic blocked_stale;

  always_comb begin
    busy = pending_q;
    if (rd_valid_o) begin
      busy[rd_col_o] = 1'b1;
    end
    blocked_stale = 1'b0;
    for (int unsigned slot = 0; slot < ENG_SLOTS; slot++) begin
      for (int unsigned pos = 0; pos < DEGREE_MAX; pos++) begin
        if (alloc_q[slot] && edge_ok_q[slot][pos] &&
            (blocked[slot][pos] != busy[edge_col_q[slot][pos]])) begin
          blocked_stale = 1'b1;
        end
      end
    end
  end

  `GDR_ASSERT(a_read_not_pending, read_fire |-> !busy[read_col])
  `GDR_ASSERT(a_blocked_tracks_pending, !start_i |-> !blocked_stale)

  // select classes as the plain function of the current state
  logic [ENG_SLOTS-1:0] slot_ok;
  logic [MAX_COLS-1:0] eligible_direct;
  logic [MAX_COLS-1:0] oldest_direct;
  logic owner_bad;

  always_comb begin
    for (int unsigned slot = 0; slot < ENG_SLOTS; slot++) begin
      slot_ok[slot] = write_ok_q[slot] && !stop_q &&
          may_overtake(ENG_SLOT_W'(slot), head_q, clean_q, et_en_i, layers_i);
    end
    owner_bad = 1'b0;
    for (int unsigned col = 0; col < MAX_COLS; col++) begin
      eligible_direct[col] = pending_q[col] && ((pending_owner_q[col] & slot_ok) != '0);
      oldest_direct[col] = pending_q[col] &&
          ((pending_owner_q[col] & slot_ok & (ENG_SLOTS'(1) << head_q)) != '0);
      if (pending_q[col] && (pending_owner_q[col] != (ENG_SLOTS'(1) << pending_slot_q[col]))) begin
        owner_bad = 1'b1;
      end
    end
  end

  `GDR_ASSERT(a_job_stable, !start_i |-> ($stable(et_en_i) && $stable(layers_i)))
  `GDR_ASSERT(a_eligible_tracks, !start_i |-> (eligible == eligible_direct))
  `GDR_ASSERT(a_oldest_tracks, !start_i |-> (oldest == oldest_direct))
  `GDR_ASSERT(a_owner_onehot, !owner_bad)

  // hazard distance, from the last read select of a layer to a read select of a column it wrote
  localparam int unsigned HAZARD_DISTANCE = 4;
  int unsigned now_q;
  int unsigned last_read_at_q[ENG_SLOTS];
  int unsigned writer_read_at_q[MAX_COLS];
  logic [MAX_COLS-1:0] written_q;
  int unsigned closest_q;
  int unsigned read_gap;

  assign read_gap = now_q - writer_read_at_q[read_col];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= 0;
      written_q <= '0;
      closest_q <= '1;
    end else begin
      now_q <= now_q + 1;
      if (read_fire && read_last) begin
        last_read_at_q[cur] <= now_q;
      end
      if (write_fire) begin
        writer_read_at_q[write_col] <= last_read_at_q[write_slot];
        written_q[write_col] <= 1'b1;
      end
      if (read_fire && written_q[read_col] && (read_gap < closest_q)) begin
        closest_q <= read_gap;
      end
      if (start_i) begin
        written_q <= '0;
      end
    end
  end

  `GDR_ASSERT(a_hazard_distance,
              (read_fire && written_q[read_col]) |-> (read_gap >= HAZARD_DISTANCE))

  final begin
    if (closest_q != '1) begin
      $display(
          "gdr_ldpc_sched: closest dependent read %0d cycles after the last read of its writer",
          closest_q);
    end
  end
`endif
  `GDR_ASSERT(a_pick_onehot, write_fire |-> $onehot(write_pick))
  `GDR_ASSERT(a_write_after_reads, write_fire |-> (reads_q[write_slot] == degree_q[write_slot]))
  `GDR_ASSERT(a_pending_slot_alloc, write_fire |-> alloc_q[write_slot])
  `GDR_ASSERT(a_no_write_after_stop, stop_q |-> !write_fire)
  `GDR_ASSERT(a_writes_bounded,
              change_valid_i |-> (writes_done_q[change_slot_i] < degree_q[change_slot_i]))
  `GDR_ASSERT(a_change_slot_alloc, change_valid_i |-> alloc_q[change_slot_i])
  `GDR_ASSERT(a_parity_slot_alloc, parity_valid_i |-> alloc_q[parity_slot_i])
  `GDR_ASSERT(a_edge_slot_free, (edge_valid_i && edge_i.first && !halt_o) |-> !alloc_q[edge_i.slot])
  `GDR_ASSERT(a_iter_in_range, finish_o |-> (finish_iter_o != '0))

endmodule
