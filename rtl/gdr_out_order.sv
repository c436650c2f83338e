`include "gdr_assert.svh"

module gdr_out_order
  import gdr_pkg::*;
(
    input logic                  clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [NUM_QUEUES-1:0] flush_active_i,

    // jobs in submission order per queue
    input  logic          register_valid_i,
    output logic          register_ready_o,
    input  gdr_dispatch_t register_i,

    // completion events
    input  logic                            done_valid_i     [NUM_ENGINES],
    input  gdr_eng_done_t                   done_i           [NUM_ENGINES],
    input  logic                            filled_valid_i,
    input  logic           [OUT_SLOT_W-1:0] filled_slot_i,
    input  logic                            harq_done_valid_i,
    output logic                            harq_done_ready_o,
    input  gdr_harq_done_t                  harq_done_i,

    // released head, completion fields without the crc results
    output logic                      rel_valid_o,
    input  logic                      rel_ready_i,
    output gdr_cpl_t                  rel_cpl_o,
    output gdr_jid_t                  rel_jid_o,
    output logic                      rel_has_slot_o,
    output logic     [OUT_SLOT_W-1:0] rel_slot_o,
    output logic     [      ZC_W-1:0] rel_zc_o,
    output logic     [       K_W-1:0] rel_kprime_o,
    output logic     [      CB_W-1:0] rel_cb_count_o,
    output logic     [      CB_W-1:0] rel_cb_index_o,
    output logic                      rel_tb_crc16_o,
    output logic     [    PROC_W-1:0] rel_harq_proc_o,
    output logic     [    ADDR_W-1:0] rel_out_addr_o
);

  localparam int unsigned LIST_DEPTH = NUM_QUEUES * RING_SLOTS;
  localparam int unsigned LIST_ADDR_W = QUEUE_W + SLOT_W;

  typedef struct packed {
    gdr_jid_t              jid;
    logic [TAG_W-1:0]      tag;
    gdr_status_e           status;
    logic [OUT_SLOT_W-1:0] out_slot;
    logic [ZC_W-1:0]       zc;
    logic [K_W-1:0]        kprime;
    logic [CB_W-1:0]       cb_count;
    logic [CB_W-1:0]       cb_index;
    logic                  tb_crc16;
    logic [PROC_W-1:0]     harq_proc;
    logic [ADDR_W-1:0]     out_addr;
  } gdr_out_entry_t;

  localparam int unsigned ENTRY_W = $bits(gdr_out_entry_t);

  logic                                            run_q;

  // list pointers
  logic           [NUM_QUEUES-1:0][    SLOT_W-1:0] tail_q;
  logic           [NUM_QUEUES-1:0][    SLOT_W-1:0] fetch_q;
  logic           [NUM_QUEUES-1:0][      SLOT_W:0] stored_q;
  logic           [NUM_QUEUES-1:0]                 head_valid_q;
  gdr_out_entry_t [NUM_QUEUES-1:0]                 head_q;
  logic           [NUM_QUEUES-1:0]                 ready_q;
  logic           [NUM_QUEUES-1:0]                 head_done;

  // events per output slot and per job
  logic           [ OUT_SLOTS-1:0]                 eng_done_q;
  logic           [ OUT_SLOTS-1:0]                 eng_converged_q;
  logic           [ OUT_SLOTS-1:0][    ITER_W-1:0] eng_iterations_q;
  logic           [ OUT_SLOTS-1:0][   CYCLE_W-1:0] eng_cycles_q;
  logic           [ OUT_SLOTS-1:0]                 filled_q;
  logic           [NUM_QUEUES-1:0][RING_SLOTS-1:0] harq_seen_q;
  logic           [NUM_QUEUES-1:0][RING_SLOTS-1:0] harq_error_q;
  logic           [NUM_QUEUES-1:0][RING_SLOTS-1:0] harq_stored_q;

  // register, fetch and release
  logic                                            reg_fire;
  logic           [   QUEUE_W-1:0]                 reg_queue;
  gdr_out_entry_t                                  reg_entry;
  logic           [NUM_QUEUES-1:0]                 fetch_want;
  logic                                            fetch_fire;
  logic           [   QUEUE_W-1:0]                 fetch_queue;
  logic           [   QUEUE_W-1:0]                 fetch_last_q;
  logic                                            fetch_pending_q;
  logic           [   QUEUE_W-1:0]                 fetch_pending_queue_q;
  logic           [   ENTRY_W-1:0]                 list_rd_data;
  logic                                            release_fire;
  logic           [   QUEUE_W-1:0]                 release_queue;
  logic           [NUM_QUEUES-1:0]                 grant_q;
  logic           [NUM_QUEUES-1:0]                 after_q;
  logic           [NUM_QUEUES-1:0]                 after_next;
  logic           [NUM_QUEUES-1:0]                 ready_next;
  logic           [NUM_QUEUES-1:0]                 pop;
  logic           [NUM_QUEUES-1:0]                 head_ok;
  logic           [NUM_QUEUES-1:0]                 head_stored;
  logic           [NUM_QUEUES-1:0]                 head_harq_error;
  logic           [   ENTRY_W-1:0]                 pick_bits;
  gdr_out_entry_t                                  pick;
  logic                                            pick_ok;
  logic                                            pick_stored;
  logic                                            pick_harq_error;
  logic                                            pick_flush;
  gdr_status_e                                     pick_status;

  logic                                            rel_valid_q;
  gdr_cpl_t                                        rel_cpl_q;
  gdr_out_entry_t                                  rel_entry_q;
  logic                                            rel_has_slot_q;

  // rotating priority, the queue after last wins first
  function automatic logic [QUEUE_W-1:0] rr_pick(input logic [NUM_QUEUES-1:0] request,
                                                 input logic [QUEUE_W-1:0] last);
    logic [QUEUE_W-1:0] choice;
    logic found;
    choice = last;
    found  = 1'b0;
    for (int unsigned offset = 1; offset <= NUM_QUEUES; offset++) begin
      if (!found && request[QUEUE_W'(32'(last)+offset)]) begin
        choice = QUEUE_W'(32'(last) + offset);
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  // the lowest request above the last release, else the lowest request
  function automatic logic [NUM_QUEUES-1:0] rr_grant(input logic [NUM_QUEUES-1:0] request,
                                                     input logic [NUM_QUEUES-1:0] after);
    logic [NUM_QUEUES-1:0] candidate;
    logic [NUM_QUEUES-1:0] below;
    candidate = ((request & after) != '0) ? (request & after) : request;
    below[0]  = 1'b0;
    for (int unsigned queue = 1; queue < NUM_QUEUES; queue++) begin
      below[queue] = below[queue-1] || candidate[queue-1];
    end
    return candidate & ~below;
  endfunction

  // the queues above a one-hot grant
  function automatic logic [NUM_QUEUES-1:0] above(input logic [NUM_QUEUES-1:0] grant);
    logic [NUM_QUEUES-1:0] mask;
    mask[0] = 1'b0;
    for (int unsigned queue = 1; queue < NUM_QUEUES; queue++) begin
      mask[queue] = mask[queue-1] || grant[queue-1];
    end
    return mask;
  endfunction

  function automatic logic [QUEUE_W-1:0] encode(input logic [NUM_QUEUES-1:0] grant);
    logic [QUEUE_W-1:0] index;
    index = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      if (grant[queue]) begin
        index = index | QUEUE_W'(queue);
      end
    end
    return index;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign register_ready_o = run_q;
  assign harq_done_ready_o = run_q;

  // registration into the queue's list
  assign reg_fire = register_valid_i && register_ready_o;
  assign reg_queue = register_i.job.jid.queue;

  always_comb begin
    reg_entry.jid = register_i.job.jid;
    reg_entry.tag = register_i.job.tag;
    reg_entry.status = register_i.job.status;
    reg_entry.out_slot = register_i.out_slot;
    reg_entry.zc = register_i.job.zc;
    reg_entry.kprime = register_i.job.kprime;
    reg_entry.cb_count = register_i.job.cb_count;
    reg_entry.cb_index = register_i.job.cb_index;
    reg_entry.tb_crc16 = register_i.job.tb_crc16;
    reg_entry.harq_proc = register_i.job.harq_proc;
    reg_entry.out_addr = register_i.job.out_addr;
  end

  // head fetch, one queue per cycle
  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      fetch_want[queue] = !head_valid_q[queue] && (stored_q[queue] != '0) &&
          !(fetch_pending_q && (fetch_pending_queue_q == QUEUE_W'(queue)));
    end
  end

  assign fetch_fire  = |fetch_want;
  assign fetch_queue = rr_pick(fetch_want, fetch_last_q);

  gdr_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(LIST_DEPTH)
  ) u_list_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (fetch_fire),
      .rd_addr_i(LIST_ADDR_W'({fetch_queue, fetch_q[fetch_queue]})),
      .rd_data_o(list_rd_data),
      .wr_en_i  (reg_fire),
      .wr_addr_i(LIST_ADDR_W'({reg_queue, tail_q[reg_queue]})),
      .wr_data_i(reg_entry)
  );

  // a head is done when every event of its job has arrived
  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      head_done[queue] = head_valid_q[queue] && ((head_q[queue].status != ST_OK) ||
          (eng_done_q[head_q[queue].out_slot] && filled_q[head_q[queue].out_slot] &&
           harq_seen_q[queue][head_q[queue].jid.slot]));
    end
  end

  // release arbitration over done heads
  // The rotating pick for the next cycle is made from the next ready set and registered one-hot,
  // so the release selects its head with an and-or of register outputs.
  assign release_fire = (|ready_q) && (!rel_valid_q || rel_ready_i);
  assign release_queue = encode(grant_q);
  assign pop = release_fire ? grant_q : '0;
  assign ready_next = head_done & ~pop;
  assign after_next = release_fire ? above(grant_q) : after_q;

  // per-queue harq flags of the head
  always_comb begin
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      head_ok[queue] = (head_q[queue].status == ST_OK);
      head_stored[queue] = harq_stored_q[queue][head_q[queue].jid.slot];
      head_harq_error[queue] = harq_error_q[queue][head_q[queue].jid.slot];
    end
  end

  // one-hot select of the granted head
  always_comb begin
    pick_bits = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      pick_bits = pick_bits | (head_q[queue] & {ENTRY_W{grant_q[queue]}});
    end
  end

  assign pick = gdr_out_entry_t'(pick_bits);
  assign pick_ok = (pick.status == ST_OK);
  assign pick_stored = |(grant_q & head_stored);
  assign pick_harq_error = |(grant_q & head_harq_error);
  assign pick_flush = |(grant_q & flush_active_i);

  always_comb begin
    pick_status = pick.status;
    if (pick_ok && pick_flush) begin
      pick_status = ST_FLUSHED;
    end else if (pick_ok && pick_harq_error) begin
      pick_status = ST_ERR_HARQ_BUS;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      fetch_q <= '0;
      stored_q <= '0;
      head_valid_q <= '0;
      ready_q <= '0;
      fetch_last_q <= '0;
      fetch_pending_q <= 1'b0;
      fetch_pending_queue_q <= '0;
      grant_q <= '0;
      after_q <= {{(NUM_QUEUES - 1) {1'b1}}, 1'b0};
      rel_valid_q <= 1'b0;
      eng_done_q <= '0;
      filled_q <= '0;
      harq_seen_q <= '0;
    end else begin
      // list pointers
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (reg_fire && reg_queue == QUEUE_W'(queue)) begin
          tail_q[queue] <= tail_q[queue] + 1'b1;
        end
        if (fetch_fire && fetch_queue == QUEUE_W'(queue)) begin
          fetch_q[queue] <= fetch_q[queue] + 1'b1;
        end
        stored_q[queue] <= stored_q[queue] + (SLOT_W + 1)'(reg_fire && reg_queue == QUEUE_W'(queue))
            - (SLOT_W + 1)'(fetch_fire && fetch_queue == QUEUE_W'(queue));
      end
      ready_q <= ready_next;
      grant_q <= rr_grant(ready_next, after_next);
      after_q <= after_next;

      // head loads and pops
      fetch_pending_q <= fetch_fire;
      if (fetch_fire) begin
        fetch_pending_queue_q <= fetch_queue;
        fetch_last_q <= fetch_queue;
      end
      if (fetch_pending_q) begin
        head_valid_q[fetch_pending_queue_q] <= 1'b1;
      end
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (pop[queue]) begin
          head_valid_q[queue] <= 1'b0;
        end
      end

      // events
      for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
        if (done_valid_i[engine]) begin
          eng_done_q[done_i[engine].out_slot] <= 1'b1;
        end
      end
      if (filled_valid_i) begin
        filled_q[filled_slot_i] <= 1'b1;
      end
      if (harq_done_valid_i && harq_done_ready_o) begin
        harq_seen_q[harq_done_i.jid.queue][harq_done_i.jid.slot] <= 1'b1;
      end
      if (release_fire && pick_ok) begin
        eng_done_q[pick.out_slot] <= 1'b0;
        filled_q[pick.out_slot]   <= 1'b0;
      end
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        if (pop[queue] && head_ok[queue]) begin
          harq_seen_q[queue][head_q[queue].jid.slot] <= 1'b0;
        end
      end

      // release register
      if (release_fire) begin
        rel_valid_q <= 1'b1;
      end else if (rel_ready_i) begin
        rel_valid_q <= 1'b0;
      end
    end
  end

  // payloads, only read while their flag is set
  always_ff @(posedge clk_i) begin
    if (fetch_pending_q) begin
      head_q[fetch_pending_queue_q] <= gdr_out_entry_t'(list_rd_data);
    end
    for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
      if (done_valid_i[engine]) begin
        eng_converged_q[done_i[engine].out_slot] <= done_i[engine].converged;
        eng_iterations_q[done_i[engine].out_slot] <= done_i[engine].iterations;
        eng_cycles_q[done_i[engine].out_slot] <= done_i[engine].cycles;
      end
    end
    if (harq_done_valid_i && harq_done_ready_o) begin
      harq_error_q[harq_done_i.jid.queue][harq_done_i.jid.slot]  <= harq_done_i.error;
      harq_stored_q[harq_done_i.jid.queue][harq_done_i.jid.slot] <= harq_done_i.stored;
    end
    if (release_fire) begin
      rel_entry_q <= pick;
      rel_has_slot_q <= pick_ok;
      rel_cpl_q <= '0;
      rel_cpl_q.tag <= pick.tag;
      rel_cpl_q.status <= pick_status;
      rel_cpl_q.queue <= release_queue;
      if (pick_ok) begin
        rel_cpl_q.harq_stored <= pick_stored;
        rel_cpl_q.converged <= eng_converged_q[pick.out_slot];
        rel_cpl_q.iterations <= eng_iterations_q[pick.out_slot];
        rel_cpl_q.cycles <= eng_cycles_q[pick.out_slot];
      end
    end
  end

  assign rel_valid_o     = rel_valid_q;
  assign rel_cpl_o       = rel_cpl_q;
  assign rel_jid_o       = rel_entry_q.jid;
  assign rel_has_slot_o  = rel_has_slot_q;
  assign rel_slot_o      = rel_entry_q.out_slot;
  assign rel_zc_o        = rel_entry_q.zc;
  assign rel_kprime_o    = rel_entry_q.kprime;
  assign rel_cb_count_o  = rel_entry_q.cb_count;
  assign rel_cb_index_o  = rel_entry_q.cb_index;
  assign rel_tb_crc16_o  = rel_entry_q.tb_crc16;
  assign rel_harq_proc_o = rel_entry_q.harq_proc;
  assign rel_out_addr_o  = rel_entry_q.out_addr;

  // a queue never has more than RING_SLOTS jobs registered and not released
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue_checks
    `GDR_ASSERT(list_not_full,
                (reg_fire && reg_queue == QUEUE_W'(queue)) |->
                (32'(stored_q[queue]) + 32'(head_valid_q[queue]) < RING_SLOTS))
    `GDR_ASSERT(ready_has_head, ready_q[queue] |-> head_valid_q[queue])
    `GDR_ASSERT(stored_in_range, 32'(stored_q[queue]) <= RING_SLOTS)
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_checks
    `GDR_ASSERT(engine_done_once, done_valid_i[engine] |-> !eng_done_q[done_i[engine].out_slot])
  end

  `GDR_ASSERT(engines_differ,
              (done_valid_i[0] && done_valid_i[1]) |-> (done_i[0].out_slot != done_i[1].out_slot))
  `GDR_ASSERT(filled_once, filled_valid_i |-> !filled_q[filled_slot_i])
  `GDR_ASSERT(
      harq_done_once,
      (harq_done_valid_i && harq_done_ready_o) |-> !harq_seen_q[harq_done_i.jid.queue][harq_done_i.jid.slot])
  `GDR_ASSERT(
      dispatched_ok,
      (reg_fire && register_i.job.status == ST_OK) |-> (register_i.job.cb_count != '0) && (register_i.job.kprime != '0))
  `GDR_ASSERT_HOLD(rel_hold, rel_valid_o, rel_ready_i, {rel_cpl_o, rel_entry_q, rel_has_slot_q})
  `GDR_ASSERT_HOLD(harq_done_hold, harq_done_valid_i, harq_done_ready_o, harq_done_i)
  `GDR_ASSERT_HOLD(register_hold, register_valid_i, register_ready_o, register_i)
  `GDR_ASSERT_KNOWN(rel_valid_known, rel_valid_o)
  `GDR_ASSERT_KNOWN(ready_known, ready_q)
  `GDR_ASSERT(grant_matches_ready, grant_q == rr_grant(ready_q, after_q))
  // the mask holds the queues above the last release
  `GDR_ASSERT(grant_is_rotation, (ready_q != '0) |-> (grant_q == (NUM_QUEUES'(1) << rr_pick(
                                 ready_q, QUEUE_W'(NUM_QUEUES - 1 - $countones(after_q))))))

endmodule
