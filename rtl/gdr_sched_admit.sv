`include "gdr_assert.svh"

module gdr_sched_admit
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
(
    input logic           clk_i,
    // sampled by disable iff in the hold assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdr_queue_cfg_t queue_cfg_i[NUM_QUEUES],

    // admission per queue, one cycle behind the state
    input  logic [NUM_QUEUES-1:0] head_valid_i,
    input  logic [NUM_QUEUES-1:0] stored_any_i,
    input  logic [NUM_QUEUES-1:0] stored_one_i,
    input  logic [   CYCLE_W-1:0] head_estimate_i   [NUM_QUEUES],
    input  logic [   CYCLE_W-1:0] head_fe_estimate_i[NUM_QUEUES],
    output logic [   CYCLE_W-1:0] head_charge_o     [NUM_QUEUES],
    output logic [NUM_QUEUES-1:0] sparse_o,
    output logic [NUM_QUEUES-1:0] admit_ok_o,
    output logic [NUM_QUEUES-1:0] short_of_work_o,
    output logic [NUM_QUEUES-1:0] active_o,
    output logic [  ENGINE_W-1:0] admit_engine_o    [NUM_QUEUES],
    output logic [    BANK_W-1:0] admit_bank_o      [NUM_QUEUES],
    output logic [OUT_SLOT_W-1:0] admit_slot_o,

    // parsed job, for the sparse mark of its transport block
    input logic               parse_valid_i,
    input logic [QUEUE_W-1:0] parse_queue_i,
    input logic               parse_first_i,

    // reservation at dispatch, and its return after a HARQ geometry error
    input logic                   reserve_valid_i,
    input logic [    QUEUE_W-1:0] reserve_queue_i,
    input logic [   ENGINE_W-1:0] reserve_engine_i,
    input logic [     BANK_W-1:0] reserve_bank_i,
    input logic [ OUT_SLOT_W-1:0] reserve_slot_i,
    input logic [    CYCLE_W-1:0] reserve_estimate_i,
    input logic [    CYCLE_W-1:0] reserve_charge_i,
    input logic [    CYCLE_W-1:0] reserve_fe_estimate_i,
    input logic [JOB_PAGES_W-1:0] reserve_pages_i,
    input logic                   reserve_sparse_i,
    input logic                   unreserve_valid_i,

    // front end and engines
    input  logic                           loaded_valid_i,
    input  logic          [  ENGINE_W-1:0] loaded_engine_i,
    input  logic          [    BANK_W-1:0] loaded_bank_i,
    input  gdr_eng_job_t                   loaded_job_i,
    output logic                           start_valid_o    [NUM_ENGINES],
    input  logic                           start_ready_i    [NUM_ENGINES],
    output logic          [    BANK_W-1:0] start_bank_o     [NUM_ENGINES],
    output gdr_eng_job_t                   start_job_o      [NUM_ENGINES],
    input  logic                           done_valid_i     [NUM_ENGINES],
    input  gdr_eng_done_t                  done_i           [NUM_ENGINES],
    input  logic                           bank_free_valid_i[NUM_ENGINES],
    input  logic          [    BANK_W-1:0] bank_free_i      [NUM_ENGINES],
    input  logic                           slot_free_valid_i,
    input  logic          [OUT_SLOT_W-1:0] slot_free_i,

    // engine deficits for the start choice
    input logic signed [DEFICIT_W-1:0] deficit_i[NUM_QUEUES],

    // charge correction, one per cycle
    output logic                           correct_valid_o,
    output logic        [     QUEUE_W-1:0] correct_queue_o,
    output logic signed [CORRECTION_W-1:0] correct_cycles_o,

    // look-aside pool pages held until the job is loaded
    output logic                   pages_release_valid_o,
    output logic [    QUEUE_W-1:0] pages_release_queue_o,
    output logic [JOB_PAGES_W-1:0] pages_release_pages_o
);

  localparam int unsigned BANKS = BANKS_PER_ENGINE;
  localparam int unsigned HELD_W = OUT_SLOT_W + 1;
  localparam int unsigned WAIT_W = CYCLE_W + 2;
  localparam int unsigned EMPTY_CYCLES = 8;

  // position of the highest set bit, zero for zero
  function automatic logic [MSB_W-1:0] msb_of(input logic [CYCLE_W-1:0] value);
    logic [MSB_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < CYCLE_W; bit_index++) begin
      if (value[bit_index]) begin
        position = MSB_W'(bit_index);
      end
    end
    return position;
  endfunction

  gdr_bank_state_e                    bank_st_q         [NUM_ENGINES] [      BANKS];
  logic            [     QUEUE_W-1:0] bank_owner_q      [NUM_ENGINES] [      BANKS];
  logic            [     CYCLE_W-1:0] bank_estimate_q   [NUM_ENGINES] [      BANKS];
  logic            [     CYCLE_W-1:0] bank_full_q       [NUM_ENGINES] [      BANKS];
  logic            [     CYCLE_W-1:0] bank_fe_estimate_q[NUM_ENGINES] [      BANKS];
  logic            [ JOB_PAGES_W-1:0] bank_pages_q      [NUM_ENGINES] [      BANKS];
  gdr_eng_job_t                       bank_job_q        [NUM_ENGINES] [      BANKS];
  logic            [       BANKS-1:0] bank_sparse_q     [NUM_ENGINES];
  logic            [       BANKS-1:0] older_q           [NUM_ENGINES] [      BANKS];
  logic            [     CYCLE_W-1:0] remain_q          [NUM_ENGINES];
  logic            [     CYCLE_W-1:0] scaled_left_q     [NUM_ENGINES];
  logic            [     CYCLE_W-1:0] full_left_q       [NUM_ENGINES];
  logic            [     SCALE_W-1:0] scale_q           [ NUM_QUEUES];
  logic                               learn_valid_q     [NUM_ENGINES];
  logic            [     QUEUE_W-1:0] learn_queue_q     [NUM_ENGINES];
  logic            [     CYCLE_W-1:0] learn_estimate_q  [NUM_ENGINES];
  logic            [     CYCLE_W-1:0] learn_cycles_q    [NUM_ENGINES];
  logic                               msb_valid_q       [NUM_ENGINES];
  logic            [     QUEUE_W-1:0] msb_queue_q       [NUM_ENGINES];
  logic            [       MSB_W-1:0] estimate_msb_q    [NUM_ENGINES];
  logic            [       MSB_W-1:0] cycles_msb_q      [NUM_ENGINES];
  logic            [      WAIT_W-1:0] wait_all_q        [NUM_ENGINES];
  logic            [      WAIT_W-1:0] wait_sparse_q     [NUM_ENGINES];
  logic            [      WAIT_W-1:0] backlog_q;
  logic            [      WAIT_W-1:0] ready_at_q        [ NUM_QUEUES];
  logic            [      WAIT_W-1:0] start_sparse_q    [ NUM_QUEUES] [NUM_ENGINES];
  logic            [      WAIT_W-1:0] start_all_q       [ NUM_QUEUES] [NUM_ENGINES];
  logic            [  NUM_QUEUES-1:0] settle_q          [          3];
  logic            [  NUM_QUEUES-1:0] admit_ok_q;
  logic            [    OUT_SLOT_W:0] slot_limit_seen_q [ NUM_QUEUES];
  logic            [  NUM_QUEUES-1:0] enable_seen_q;
  logic            [  NUM_QUEUES-1:0] limit_held;
  logic                               enable_held;
  logic            [  NUM_QUEUES-1:0] sooner_q;
  logic            [  NUM_QUEUES-1:0] no_later_q;
  logic            [  NUM_QUEUES-1:0] tb_sparse_q;
  logic            [  NUM_QUEUES-1:0] holds_job;
  logic            [  NUM_QUEUES-1:0] holds_bank;
  logic            [  NUM_QUEUES-1:0] correcting;
  logic            [ NUM_ENGINES-1:0] no_spare;
  logic            [EMPTY_CYCLES-2:0] no_spare_q        [NUM_ENGINES];
  logic            [ NUM_ENGINES-1:0] empty_engine;
  logic            [ NUM_ENGINES-1:0] by_load_q         [ NUM_QUEUES];

  logic            [   OUT_SLOTS-1:0] slot_free_q;
  logic            [     QUEUE_W-1:0] slot_owner_q      [  OUT_SLOTS];
  logic            [      HELD_W-1:0] held_q            [ NUM_QUEUES];

  logic                               start_valid_q     [NUM_ENGINES];
  logic            [      BANK_W-1:0] start_bank_q      [NUM_ENGINES];
  gdr_eng_job_t                       start_job_q       [NUM_ENGINES];
  logic                               pend_valid_q      [NUM_ENGINES];
  logic            [     QUEUE_W-1:0] pend_queue_q      [NUM_ENGINES];
  logic signed     [CORRECTION_W-1:0] pend_cycles_q     [NUM_ENGINES];
  logic                               reserved_valid_q;
  // a plain register, which synthesis would otherwise extract and recode as a state machine
  (* fsm_encoding = "none" *)
  logic            [     QUEUE_W-1:0] reserved_queue_q;
  logic            [    ENGINE_W-1:0] reserved_engine_q;
  logic            [      BANK_W-1:0] reserved_bank_q;
  logic            [  OUT_SLOT_W-1:0] reserved_slot_q;

  logic            [       BANKS-1:0] bank_free_mask    [NUM_ENGINES];
  logic            [      BANK_W-1:0] first_free_bank   [NUM_ENGINES];
  logic            [       BANKS-1:0] loaded_mask       [NUM_ENGINES];
  logic            [       BANKS-1:0] start_cand        [NUM_ENGINES];
  logic                               start_pick        [NUM_ENGINES];
  logic            [      BANK_W-1:0] start_best        [NUM_ENGINES];
  logic                               start_take        [NUM_ENGINES];
  logic            [    OUT_SLOT_W:0] free_slots;
  logic            [  OUT_SLOT_W-1:0] first_free_slot;
  logic            [       QUEUE_W:0] needy_count;
  logic            [  NUM_QUEUES-1:0] needy;
  logic                               correct_take      [NUM_ENGINES];

  // free banks per engine
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      first_free_bank[engine] = '0;
      for (int bank = BANKS - 1; bank >= 0; bank--) begin
        bank_free_mask[engine][bank] = (bank_st_q[engine][bank] == BK_FREE);
        if (bank_free_mask[engine][bank]) begin
          first_free_bank[engine] = BANK_W'(bank);
        end
      end
    end
  end

  // free output slots and queues still owed one
  always_comb begin
    free_slots = '0;
    first_free_slot = '0;
    for (int slot = OUT_SLOTS - 1; slot >= 0; slot--) begin
      free_slots = free_slots + (OUT_SLOT_W + 1)'(slot_free_q[slot]);
      if (slot_free_q[slot]) begin
        first_free_slot = OUT_SLOT_W'(slot);
      end
    end
    needy_count = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      needy[q] = queue_cfg_i[q].enable && (held_q[q] == '0);
      needy_count = needy_count + (QUEUE_W + 1)'(needy[q]);
    end
  end

  // jobs a queue holds that have not started (stored, reserved or loaded), banks it holds up
  // to the end of their decode, and corrections not yet taken
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      holds_job[q]  = stored_any_i[q];
      holds_bank[q] = 1'b0;
      correcting[q] = 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (bank_owner_q[engine][bank] == QUEUE_W'(q)) begin
            if ((bank_st_q[engine][bank] == BK_RESV) || (bank_st_q[engine][bank] == BK_LOADED)) begin
              holds_job[q]  = 1'b1;
              holds_bank[q] = 1'b1;
            end
            if (bank_st_q[engine][bank] == BK_DECODE) begin
              holds_bank[q] = 1'b1;
            end
          end
        end
        if (pend_valid_q[engine] && (pend_queue_q[engine] == QUEUE_W'(q))) begin
          correcting[q] = 1'b1;
        end
      end
    end
  end

  // activity is registered, so a queue's last correction reaches its deficit before it is idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_o <= '0;
    end else begin
      active_o <= stored_any_i | holds_bank | correcting;
    end
  end

  // An engine is empty after eight cycles without a reserved or loaded bank. Admission follows
  // a bank change within four cycles, so a queue whose spare has just started is admitted
  // again before the engine counts as empty.
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      no_spare[engine] = 1'b1;
      for (int bank = 0; bank < BANKS; bank++) begin
        if ((bank_st_q[engine][bank] == BK_RESV) || (bank_st_q[engine][bank] == BK_LOADED)) begin
          no_spare[engine] = 1'b0;
        end
      end
      empty_engine[engine] = no_spare[engine] && (no_spare_q[engine] == '1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        no_spare_q[engine] <= '0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        no_spare_q[engine] <= {no_spare_q[engine][EMPTY_CYCLES-3:0], no_spare[engine]};
      end
    end
  end

  // A transport block is sparse when its first block is parsed while the queue holds no job
  // that waits to start. Every later job of the queue belongs to it until the next first block.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tb_sparse_q <= '0;
    end else if (parse_valid_i && parse_first_i) begin
      tb_sparse_q[parse_queue_i] <= !holds_job[parse_queue_i];
    end
  end

  // admission per queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sparse_o        <= '0;
      admit_ok_q      <= '0;
      enable_seen_q   <= '0;
      short_of_work_o <= '0;
      admit_slot_o    <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        admit_engine_o[q] <= '0;
        admit_bank_o[q] <= '0;
        slot_limit_seen_q[q] <= '0;
      end
    end else begin
      admit_slot_o <= first_free_slot;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [NUM_ENGINES-1:0] can;
        logic slot_ok;
        logic waiting;
        logic place_ok;
        logic [ENGINE_W-1:0] engine_pick;
        waiting = 1'b0;
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          logic spare;
          spare = 1'b0;
          for (int bank = 0; bank < BANKS; bank++) begin
            if ((bank_owner_q[engine][bank] == QUEUE_W'(q))
                && ((bank_st_q[engine][bank] == BK_RESV) || (bank_st_q[engine][bank] == BK_LOADED))) begin
              spare   = 1'b1;
              waiting = 1'b1;
            end
          end
          can[engine] = (bank_free_mask[engine] != '0) && !spare;
        end

        // the reserve keeps one slot for every other enabled queue that holds none
        slot_ok = (held_q[q] < HELD_W'(queue_cfg_i[q].slot_limit))
                  && ((QUEUE_W + 2)'(free_slots) > ((QUEUE_W + 2)'(needy_count) - (QUEUE_W + 2)'(needy[q])));

        // The job goes where it would start first. When only the later engine has a bank for
        // it, the job waits instead.
        if (can[0] && can[1]) begin
          engine_pick = ENGINE_W'(sooner_q[q]);
          place_ok = 1'b1;
        end else if (can[1]) begin
          engine_pick = ENGINE_W'(1);
          place_ok = no_later_q[q];
        end else begin
          engine_pick = ENGINE_W'(0);
          place_ok = !sooner_q[q];
        end
        sparse_o[q] <= tb_sparse_q[q] || (stored_one_i[q] && !waiting);
        admit_ok_q[q] <= slot_ok && (can != '0) && place_ok && settle_q[2][q];
        slot_limit_seen_q[q] <= queue_cfg_i[q].slot_limit;
        enable_seen_q[q] <= queue_cfg_i[q].enable;
        short_of_work_o[q] <= empty_engine[engine_pick] && by_load_q[q][engine_pick];
        admit_engine_o[q] <= engine_pick;
        admit_bank_o[q] <= first_free_bank[engine_pick];
      end
    end
  end

  // Admission is judged a cycle ahead, while the pick sees the slot limits as they are now. A
  // judgement made before a slot limit changed is withheld for a cycle, and so is every queue's
  // after an enable changed, because the slot reserve counts the enabled queues.
  always_comb begin
    enable_held = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      limit_held[q] = (queue_cfg_i[q].slot_limit == slot_limit_seen_q[q]);
      enable_held   = enable_held && (queue_cfg_i[q].enable == enable_seen_q[q]);
    end
  end

  assign admit_ok_o = admit_ok_q & limit_held & {NUM_QUEUES{enable_held}};

  // Start choice: the oldest sparse job, otherwise the queue with the largest deficit and then
  // the oldest load. Sparse jobs ignore the deficit, which already holds their own charge.
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      logic any_sparse;
      for (int bank = 0; bank < BANKS; bank++) begin
        loaded_mask[engine][bank] = (bank_st_q[engine][bank] == BK_LOADED);
      end
      any_sparse = (loaded_mask[engine] & bank_sparse_q[engine]) != '0;
      start_cand[engine] = any_sparse ? (loaded_mask[engine] & bank_sparse_q[engine]) : loaded_mask[engine];

      start_pick[engine] = 1'b0;
      start_best[engine] = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        logic wins;
        logic signed [DEFICIT_W-1:0] mine;
        wins = start_cand[engine][bank];
        mine = deficit_i[bank_owner_q[engine][bank]];
        for (int other = 0; other < BANKS; other++) begin
          logic signed [DEFICIT_W-1:0] theirs;
          logic ahead;
          theirs = deficit_i[bank_owner_q[engine][other]];
          ahead  = older_q[engine][other][bank];
          if (!any_sparse) begin
            ahead = (theirs > mine) || ((theirs == mine) && older_q[engine][other][bank]);
          end
          if ((other != bank) && start_cand[engine][other] && ahead) begin
            wins = 1'b0;
          end
        end
        if (wins) begin
          start_pick[engine] = 1'b1;
          start_best[engine] = BANK_W'(bank);
        end
      end
    end
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_start_take
    assign start_take[engine] = start_valid_q[engine] && start_ready_i[engine];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        start_valid_q[engine] <= 1'b0;
        start_bank_q[engine]  <= '0;
        start_job_q[engine]   <= '0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (start_take[engine]) begin
          start_valid_q[engine] <= 1'b0;
        end else if (!start_valid_q[engine] && start_ready_i[engine] && start_pick[engine]) begin
          start_valid_q[engine] <= 1'b1;
          start_bank_q[engine]  <= start_best[engine];
          start_job_q[engine]   <= bank_job_q[engine][start_best[engine]];
        end
      end
    end
  end

  assign start_valid_o = start_valid_q;
  assign start_bank_o  = start_bank_q;
  assign start_job_o   = start_job_q;

  // the reservation of the last dispatch, returned on a geometry error
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_valid_q  <= 1'b0;
      reserved_queue_q  <= '0;
      reserved_engine_q <= '0;
      reserved_bank_q   <= '0;
      reserved_slot_q   <= '0;
    end else if (reserve_valid_i) begin
      reserved_valid_q  <= 1'b1;
      reserved_queue_q  <= reserve_queue_i;
      reserved_engine_q <= reserve_engine_i;
      reserved_bank_q   <= reserve_bank_i;
      reserved_slot_q   <= reserve_slot_i;
    end else if (unreserve_valid_i) begin
      reserved_valid_q <= 1'b0;
    end
  end

  // bank states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          bank_st_q[engine][bank] <= BK_FREE;
          bank_owner_q[engine][bank] <= '0;
          bank_estimate_q[engine][bank] <= '0;
          bank_full_q[engine][bank] <= '0;
          bank_fe_estimate_q[engine][bank] <= '0;
          bank_pages_q[engine][bank] <= '0;
          bank_job_q[engine][bank] <= '0;
          older_q[engine][bank] <= '0;
        end
        bank_sparse_q[engine] <= '0;
      end
    end else begin
      if (reserve_valid_i) begin
        bank_st_q[reserve_engine_i][reserve_bank_i] <= BK_RESV;
        bank_sparse_q[reserve_engine_i][reserve_bank_i] <= reserve_sparse_i;
        bank_owner_q[reserve_engine_i][reserve_bank_i] <= reserve_queue_i;
        bank_estimate_q[reserve_engine_i][reserve_bank_i] <= reserve_charge_i;
        bank_full_q[reserve_engine_i][reserve_bank_i] <= reserve_estimate_i;
        bank_fe_estimate_q[reserve_engine_i][reserve_bank_i] <= reserve_fe_estimate_i;
        bank_pages_q[reserve_engine_i][reserve_bank_i] <= reserve_pages_i;
      end
      if (unreserve_valid_i) begin
        bank_st_q[reserved_engine_q][reserved_bank_q] <= BK_FREE;
      end
      if (loaded_valid_i) begin
        bank_st_q[loaded_engine_i][loaded_bank_i]  <= BK_LOADED;
        bank_job_q[loaded_engine_i][loaded_bank_i] <= loaded_job_i;
        for (int other = 0; other < BANKS; other++) begin
          older_q[loaded_engine_i][loaded_bank_i][other] <= 1'b0;
          if (BANK_W'(other) != loaded_bank_i) begin
            older_q[loaded_engine_i][other][loaded_bank_i] <= 1'b1;
          end
        end
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (start_take[engine]) begin
          bank_st_q[engine][start_bank_q[engine]] <= BK_DECODE;
        end
        if (done_valid_i[engine]) begin
          bank_st_q[engine][done_i[engine].bank] <= BK_READOUT;
        end
        if (bank_free_valid_i[engine]) begin
          bank_st_q[engine][bank_free_i[engine]] <= BK_FREE;
        end
      end
    end
  end

  // Remaining estimate of the running decode. It counts down the scaled estimate, and a decode
  // that outlasts it is taken to run to its full estimate. A done clears it, so an early
  // termination is seen at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        remain_q[engine] <= '0;
        scaled_left_q[engine] <= '0;
        full_left_q[engine] <= '0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        logic [CYCLE_W-1:0] scaled_next;
        logic [CYCLE_W-1:0] full_next;
        scaled_next = (scaled_left_q[engine] != '0) ? scaled_left_q[engine] - 1'b1 : '0;
        full_next   = (full_left_q[engine] != '0) ? full_left_q[engine] - 1'b1 : '0;
        if (start_take[engine]) begin
          remain_q[engine] <= bank_estimate_q[engine][start_bank_q[engine]];
          scaled_left_q[engine] <= bank_estimate_q[engine][start_bank_q[engine]];
          full_left_q[engine] <= bank_full_q[engine][start_bank_q[engine]];
        end else if (done_valid_i[engine]) begin
          remain_q[engine] <= '0;
          scaled_left_q[engine] <= '0;
          full_left_q[engine] <= '0;
        end else begin
          remain_q[engine] <= (scaled_next != '0) ? scaled_next : full_next;
          scaled_left_q[engine] <= scaled_next;
          full_left_q[engine] <= full_next;
        end
      end
    end
  end

  // learned scale of each queue, from the estimate and cycles of its last finished decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        learn_valid_q[engine] <= 1'b0;
        learn_queue_q[engine] <= '0;
        learn_estimate_q[engine] <= '0;
        learn_cycles_q[engine] <= '0;
        msb_valid_q[engine] <= 1'b0;
        msb_queue_q[engine] <= '0;
        estimate_msb_q[engine] <= '0;
        cycles_msb_q[engine] <= '0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        scale_q[q] <= '0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        learn_valid_q[engine] <= done_valid_i[engine];
        if (done_valid_i[engine]) begin
          learn_queue_q[engine] <= bank_owner_q[engine][done_i[engine].bank];
          learn_estimate_q[engine] <= bank_full_q[engine][done_i[engine].bank];
          learn_cycles_q[engine] <= done_i[engine].cycles;
        end
        msb_valid_q[engine] <= learn_valid_q[engine];
        msb_queue_q[engine] <= learn_queue_q[engine];
        estimate_msb_q[engine] <= msb_of(learn_estimate_q[engine]);
        cycles_msb_q[engine] <= msb_of(learn_cycles_q[engine]);
      end

      // engine 1 last, so it wins when both engines finish a decode of one queue together
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (msb_valid_q[engine]) begin
          logic [MSB_W:0] gap;
          gap = {1'b0, estimate_msb_q[engine]} - {1'b0, cycles_msb_q[engine]};
          if (gap[MSB_W] || (estimate_msb_q[engine] == cycles_msb_q[engine])) begin
            scale_q[msb_queue_q[engine]] <= '0;
          end else if (gap >= (MSB_W + 1)'((1 << SCALE_W) - 1)) begin
            scale_q[msb_queue_q[engine]] <= '1;
          end else begin
            scale_q[msb_queue_q[engine]] <= SCALE_W'(gap);
          end
        end
      end
    end
  end

  // estimate of each head as charged and placed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head_charge_o[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        head_charge_o[q] <= head_estimate_i[q] >> scale_q[q];
      end
    end
  end

  // start time of a new job on each engine, for a sparse job and for any other job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        wait_all_q[engine] <= '0;
        wait_sparse_q[engine] <= '0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        logic [WAIT_W-1:0] wait_all;
        logic [WAIT_W-1:0] wait_sparse;
        logic [WAIT_W-1:0] ahead;
        // masked terms summed as one tree rather than a chain of adds and selects
        wait_all = WAIT_W'(remain_q[engine]);
        wait_sparse = WAIT_W'(remain_q[engine]);
        for (int bank = 0; bank < BANKS; bank++) begin
          ahead = ((bank_st_q[engine][bank] == BK_RESV) || (bank_st_q[engine][bank] == BK_LOADED)) ?
              WAIT_W'(bank_estimate_q[engine][bank]) : '0;
          wait_all = wait_all + ahead;
          wait_sparse = wait_sparse + (bank_sparse_q[engine][bank] ? ahead : '0);
        end
        wait_all_q[engine] <= wait_all;
        wait_sparse_q[engine] <= wait_sparse;
      end
    end
  end

  // front-end work ahead of a new job: the loads of reserved banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
    end else begin
      logic [WAIT_W-1:0] backlog;
      backlog = '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          backlog = backlog + ((bank_st_q[engine][bank] == BK_RESV) ?
              WAIT_W'(bank_fe_estimate_q[engine][bank]) : '0);
        end
      end
      backlog_q <= backlog;
    end
  end

  // A sparse job that is not loaded by the next swap misses it, and a job of another queue
  // loaded there starts first, so that job's decode is added.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        ready_at_q[q] <= '0;
        by_load_q[q]  <= '0;
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          start_sparse_q[q][engine] <= '0;
          start_all_q[q][engine] <= '0;
        end
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        ready_at_q[q] <= backlog_q + WAIT_W'(head_fe_estimate_i[q]);
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          start_sparse_q[q][engine] <= (wait_sparse_q[engine] < ready_at_q[q]) ? wait_all_q[engine]
                                                                                : wait_sparse_q[engine];
          start_all_q[q][engine] <= wait_all_q[engine];
          by_load_q[q][engine] <= (start_all_q[q][engine] <= ready_at_q[q]);
        end
      end
    end
  end

  // A new head is admitted once its front-end estimate has passed the start-time stages.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < 3; stage++) begin
        settle_q[stage] <= '0;
      end
    end else begin
      settle_q[0] <= head_valid_i;
      settle_q[1] <= settle_q[0] & head_valid_i;
      settle_q[2] <= settle_q[1] & head_valid_i;
    end
  end

  // Engine 1 starts the job sooner, or no later, than engine 0. A start time below the time
  // the job is loaded counts as that time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sooner_q   <= '0;
      no_later_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [WAIT_W-1:0] time0;
        logic [WAIT_W-1:0] time1;
        time0 = sparse_o[q] ? start_sparse_q[q][0] : start_all_q[q][0];
        time1 = sparse_o[q] ? start_sparse_q[q][1] : start_all_q[q][1];
        sooner_q[q]   <= (time1 < time0) && (ready_at_q[q] < time0);
        no_later_q[q] <= (time1 <= time0) || (time1 <= ready_at_q[q]);
      end
    end
  end

  // output slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_free_q <= '1;
      for (int slot = 0; slot < OUT_SLOTS; slot++) begin
        slot_owner_q[slot] <= '0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        held_q[q] <= '0;
      end
    end else begin
      if (reserve_valid_i) begin
        slot_free_q[reserve_slot_i]  <= 1'b0;
        slot_owner_q[reserve_slot_i] <= reserve_queue_i;
      end
      if (unreserve_valid_i) begin
        slot_free_q[reserved_slot_q] <= 1'b1;
      end
      if (slot_free_valid_i) begin
        slot_free_q[slot_free_i] <= 1'b1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [HELD_W-1:0] held;
        held = held_q[q];
        if (reserve_valid_i && (reserve_queue_i == QUEUE_W'(q))) begin
          held = held + 1'b1;
        end
        if (unreserve_valid_i && (reserved_queue_q == QUEUE_W'(q))) begin
          held = held - 1'b1;
        end
        if (slot_free_valid_i && (slot_owner_q[slot_free_i] == QUEUE_W'(q))) begin
          held = held - 1'b1;
        end
        held_q[q] <= held;
      end
    end
  end

  // Corrections leave one per cycle, engine 0 first. Done pulses of one engine are far
  // apart, so none is lost.
  always_comb begin
    correct_valid_o  = 1'b0;
    correct_queue_o  = '0;
    correct_cycles_o = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      correct_take[engine] = 1'b0;
    end
    for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
      if (pend_valid_q[engine]) begin
        correct_valid_o  = 1'b1;
        correct_queue_o  = pend_queue_q[engine];
        correct_cycles_o = pend_cycles_q[engine];
        for (int other = 0; other < NUM_ENGINES; other++) begin
          correct_take[other] = (other == engine);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        pend_valid_q[engine]  <= 1'b0;
        pend_queue_q[engine]  <= '0;
        pend_cycles_q[engine] <= '0;
      end
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (done_valid_i[engine]) begin
          pend_valid_q[engine] <= 1'b1;
          pend_queue_q[engine] <= bank_owner_q[engine][done_i[engine].bank];
          pend_cycles_q[engine] <= CORRECTION_W'(bank_estimate_q[engine][done_i[engine].bank])
                                   - CORRECTION_W'(done_i[engine].cycles);
        end else if (correct_take[engine]) begin
          pend_valid_q[engine] <= 1'b0;
        end
      end
    end
  end

  // look-aside pool pages of a job are released once the job is loaded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pages_release_valid_o <= 1'b0;
      pages_release_queue_o <= '0;
      pages_release_pages_o <= '0;
    end else begin
      pages_release_valid_o <= loaded_valid_i;
      if (loaded_valid_i) begin
        pages_release_queue_o <= bank_owner_q[loaded_engine_i][loaded_bank_i];
        pages_release_pages_o <= bank_pages_q[loaded_engine_i][loaded_bank_i];
      end
    end
  end

`ifndef SYNTHESIS
  logic [31:0] slots_accounted;
  logic        spare_ok;

  always_comb begin
    slots_accounted = 32'(free_slots);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      slots_accounted = slots_accounted + 32'(held_q[q]);
    end
    spare_ok = 1'b1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        int spares;
        spares = 0;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (((bank_st_q[engine][bank] == BK_RESV) || (bank_st_q[engine][bank] == BK_LOADED))
              && (bank_owner_q[engine][bank] == QUEUE_W'(q))) begin
            spares++;
          end
        end
        if (spares > 1) begin
          spare_ok = 1'b0;
        end
      end
    end
  end

  `GDR_ASSERT(slots_conserved, slots_accounted == OUT_SLOTS)
  `GDR_ASSERT(one_spare_per_engine, spare_ok)
`endif

  `GDR_ASSERT(reserve_free_bank,
              reserve_valid_i |-> (bank_st_q[reserve_engine_i][reserve_bank_i] == BK_FREE))
  `GDR_ASSERT(reserve_free_slot, reserve_valid_i |-> slot_free_q[reserve_slot_i])
  `GDR_ASSERT(
      reserve_within_slot_limit,
      reserve_valid_i |-> (held_q[reserve_queue_i] < HELD_W'(queue_cfg_i[reserve_queue_i].slot_limit)))
  `GDR_ASSERT(unreserve_after_reserve, unreserve_valid_i |-> (reserved_valid_q && !reserve_valid_i))
  `GDR_ASSERT(loaded_reserved_bank,
              loaded_valid_i |-> (bank_st_q[loaded_engine_i][loaded_bank_i] == BK_RESV))
  `GDR_ASSERT(
      loaded_owner,
      loaded_valid_i |-> (loaded_job_i.jid.queue == bank_owner_q[loaded_engine_i][loaded_bank_i]))
  `GDR_ASSERT(done_decoding_bank_0, done_valid_i[0] |-> (bank_st_q[0][done_i[0].bank] == BK_DECODE))
  `GDR_ASSERT(done_decoding_bank_1, done_valid_i[1] |-> (bank_st_q[1][done_i[1].bank] == BK_DECODE))
  `GDR_ASSERT(free_readout_bank_0,
              bank_free_valid_i[0] |-> (bank_st_q[0][bank_free_i[0]] == BK_READOUT))
  `GDR_ASSERT(free_readout_bank_1,
              bank_free_valid_i[1] |-> (bank_st_q[1][bank_free_i[1]] == BK_READOUT))
  `GDR_ASSERT(slot_free_held, slot_free_valid_i |-> !slot_free_q[slot_free_i])
  `GDR_ASSERT(correction_not_lost_0, done_valid_i[0] |-> (!pend_valid_q[0] || correct_take[0]))
  `GDR_ASSERT(correction_not_lost_1, done_valid_i[1] |-> (!pend_valid_q[1] || correct_take[1]))

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_start_check
    logic                      valid;
    logic                      ready;
    logic         [BANK_W-1:0] bank;
    gdr_eng_job_t              job;

    assign valid = start_valid_q[engine];
    assign ready = start_ready_i[engine];
    assign bank  = start_bank_q[engine];
    assign job   = start_job_q[engine];

    `GDR_ASSERT_HOLD(start_hold, valid, ready, {bank, job})
  end

endmodule
