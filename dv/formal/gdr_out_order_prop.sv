`include "gdr_prove.svh"

module gdr_out_order_prop
  import gdr_pkg::*;
#(
    localparam int unsigned SEQ_W = 8,
    localparam int unsigned STIM_W = 12 + 3 * OUT_SLOT_W
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic                  reg_raw;
  logic                  reg_queue_raw;
  logic                  reg_ok;
  logic [OUT_SLOT_W-1:0] reg_slot;
  logic                  done_raw;
  logic                  done_engine;
  logic [OUT_SLOT_W-1:0] done_slot;
  logic                  filled_raw;
  logic                  harq_raw;
  logic [OUT_SLOT_W-1:0] event_slot;
  logic                  harq_error;
  logic                  rel_ready;
  logic [1:0]            flush_raw;
  logic                  unused_stim;

  logic                  register_valid;
  logic                  register_ready;
  gdr_dispatch_t         register_job;
  logic [QUEUE_W-1:0]    reg_queue;
  logic                  done_valid[NUM_ENGINES];
  gdr_eng_done_t         done[NUM_ENGINES];
  logic                  filled_valid;
  logic                  harq_done_valid;
  logic                  harq_done_ready;
  gdr_harq_done_t        harq_done;
  logic [NUM_QUEUES-1:0] flush_active;
  logic                  rel_valid;
  gdr_cpl_t              rel_cpl;
  gdr_jid_t              rel_jid;
  logic                  rel_has_slot;
  logic [OUT_SLOT_W-1:0] rel_slot;
  logic                  rel_fire;

  // jobs registered and released per queue, slots in use and their events
  logic [NUM_QUEUES-1:0][SEQ_W-1:0] registered_q;
  logic [NUM_QUEUES-1:0][SEQ_W-1:0] released_q;
  logic [OUT_SLOTS-1:0] busy_q;
  logic [OUT_SLOTS-1:0] done_sent_q;
  logic [OUT_SLOTS-1:0] filled_sent_q;
  logic [OUT_SLOTS-1:0] harq_sent_q;
  gdr_jid_t slot_jid_q[OUT_SLOTS];
  logic [SEQ_W-1:0] outstanding;

  assign {reg_raw, reg_queue_raw, reg_ok, reg_slot, done_raw, done_engine, done_slot, filled_raw,
          harq_raw, event_slot, harq_error, rel_ready, flush_raw, unused_stim} = stim_i;

  // two queues, the first and the last
  assign reg_queue = {QUEUE_W{reg_queue_raw}};
  assign outstanding = registered_q[reg_queue] - released_q[reg_queue];
  assign register_valid = reg_raw && register_ready && (32'(outstanding) < RING_SLOTS - 1)
                       && (!reg_ok || !busy_q[reg_slot]);

  always_comb begin
    register_job = '0;
    register_job.job.jid.queue = reg_queue;
    register_job.job.jid.slot = SLOT_W'(registered_q[reg_queue]);
    register_job.job.tag = TAG_W'(registered_q[reg_queue]);
    register_job.job.status = reg_ok ? ST_OK : ST_ERR_BG;
    register_job.job.cb_count = CB_W'(1);
    register_job.job.kprime = K_W'(40);
    register_job.out_slot = reg_slot;
  end

  // each event once per job, engines on different slots
  always_comb begin
    for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
      done_valid[engine] = 1'b0;
      done[engine] = '0;
    end
    done_valid[done_engine] = done_raw && busy_q[done_slot] && !done_sent_q[done_slot];
    done[done_engine].out_slot = done_slot;
    done[done_engine].iterations = ITER_W'(3);
    done[done_engine].converged = 1'b1;
  end

  assign filled_valid = filled_raw && busy_q[event_slot] && !filled_sent_q[event_slot];
  assign harq_done_valid = harq_raw && harq_done_ready && busy_q[event_slot] && !harq_sent_q[event_slot];
  assign harq_done = '{jid: slot_jid_q[event_slot], error: harq_error, stored: 1'b1};
  assign flush_active = {flush_raw[1], {(NUM_QUEUES - 2) {1'b0}}, flush_raw[0]};

  gdr_out_order u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_active_i   (flush_active),
      .register_valid_i (register_valid),
      .register_ready_o (register_ready),
      .register_i       (register_job),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .filled_valid_i   (filled_valid),
      .filled_slot_i    (event_slot),
      .harq_done_valid_i(harq_done_valid),
      .harq_done_ready_o(harq_done_ready),
      .harq_done_i      (harq_done),
      .rel_valid_o      (rel_valid),
      .rel_ready_i      (rel_ready),
      .rel_cpl_o        (rel_cpl),
      .rel_jid_o        (rel_jid),
      .rel_has_slot_o   (rel_has_slot),
      .rel_slot_o       (rel_slot),
      .rel_zc_o         (),
      .rel_kprime_o     (),
      .rel_cb_count_o   (),
      .rel_cb_index_o   (),
      .rel_tb_crc16_o   (),
      .rel_harq_proc_o  (),
      .rel_out_addr_o   ()
  );

  assign rel_fire = rel_valid && rel_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      registered_q <= '0;
      released_q <= '0;
      busy_q <= '0;
      done_sent_q <= '0;
      filled_sent_q <= '0;
      harq_sent_q <= '0;
    end else begin
      if (register_valid) begin
        registered_q[reg_queue] <= registered_q[reg_queue] + 1'b1;
      end
      if (register_valid && reg_ok) begin
        busy_q[reg_slot] <= 1'b1;
        done_sent_q[reg_slot] <= 1'b0;
        filled_sent_q[reg_slot] <= 1'b0;
        harq_sent_q[reg_slot] <= 1'b0;
      end
      if (done_valid[done_engine]) begin
        done_sent_q[done_slot] <= 1'b1;
      end
      if (filled_valid) begin
        filled_sent_q[event_slot] <= 1'b1;
      end
      if (harq_done_valid) begin
        harq_sent_q[event_slot] <= 1'b1;
      end
      if (rel_fire) begin
        released_q[rel_cpl.queue] <= released_q[rel_cpl.queue] + 1'b1;
        if (rel_has_slot) begin
          busy_q[rel_slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (register_valid && reg_ok) begin
      slot_jid_q[reg_slot] <= register_job.job.jid;
    end
  end

  // induction invariants, read from the order lists by hierarchical names
  localparam int unsigned LIST_DEPTH = NUM_QUEUES * RING_SLOTS;

  // the list entry of gdr_out_order, field for field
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
  } list_entry_t;

  list_entry_t                  list_word [LIST_DEPTH];
  list_entry_t                  read_word;
  logic [OUT_SLOTS-1:0][7:0]    owners;
  logic [OUT_SLOTS-1:0]         rel_owner;
  logic                         lists_ok;
  logic                         slots_ok;
  logic                         arbiter_ok;

  for (genvar index = 0; index < LIST_DEPTH; index++) begin : g_words
    assign list_word[index] = list_entry_t'(u_dut.u_list_ram.g_flops.mem[index]);
  end
  assign read_word = list_entry_t'(u_dut.u_list_ram.g_flops.rd_data_q);

  // job seq of the queue as registered by this wrapper
  function automatic logic job_matches(input list_entry_t entry, input int unsigned queue,
                                       input logic [SEQ_W-1:0] seq);
    return (32'(entry.jid.queue) == queue) && (entry.jid.slot == SLOT_W'(seq))
        && (entry.tag == TAG_W'(seq)) && ((entry.status == ST_OK) || (entry.status == ST_ERR_BG));
  endfunction

  // the output slot of a decoded job is busy and names the job
  function automatic logic slot_owned(input list_entry_t entry, input logic [OUT_SLOTS-1:0] busy,
                                      input gdr_jid_t owner);
    return (entry.status != ST_OK) || (busy[entry.out_slot] && (owner == entry.jid));
  endfunction

  always_comb begin
    for (int unsigned slot = 0; slot < OUT_SLOTS; slot++) begin
      rel_owner[slot] = u_dut.rel_valid_q && u_dut.rel_has_slot_q
          && (32'(u_dut.rel_entry_q.out_slot) == slot);
    end
  end

  // every job registered and not released sits in exactly one place, in order
  always_comb begin
    logic                  rel_here;
    logic                  pend_here;
    logic [SEQ_W-1:0]      seq;
    logic [SLOT_W-1:0]     position;
    list_entry_t           entry;
    entry = '0;
    seq = '0;
    position = '0;
    lists_ok = 1'b1;
    for (int unsigned slot = 0; slot < OUT_SLOTS; slot++) begin
      owners[slot] = '0;
    end
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      rel_here = u_dut.rel_valid_q && (32'(u_dut.rel_cpl_q.queue) == queue);
      pend_here = u_dut.fetch_pending_q && (32'(u_dut.fetch_pending_queue_q) == queue);
      lists_ok = lists_ok && (u_dut.tail_q[queue] == SLOT_W'(registered_q[queue]))
          && (u_dut.fetch_q[queue] == u_dut.tail_q[queue] - SLOT_W'(u_dut.stored_q[queue]))
          && (32'(u_dut.stored_q[queue]) <= RING_SLOTS)
          && (32'(SEQ_W'(registered_q[queue] - released_q[queue])) < RING_SLOTS)
          && (SEQ_W'(registered_q[queue] - released_q[queue]) == SEQ_W'(u_dut.stored_q[queue])
              + SEQ_W'(pend_here) + SEQ_W'(u_dut.head_valid_q[queue]) + SEQ_W'(rel_here))
          && !(pend_here && u_dut.head_valid_q[queue])
          && (((queue == 0) || (queue == NUM_QUEUES - 1))
              || ((registered_q[queue] == '0) && (released_q[queue] == '0)));

      // release register
      if (rel_here) begin
        entry = u_dut.rel_entry_q;
        lists_ok = lists_ok && (u_dut.rel_cpl_q.tag == TAG_W'(released_q[queue]))
            && job_matches(entry, queue, released_q[queue])
            && (u_dut.rel_has_slot_q == (entry.status == ST_OK));
        if (u_dut.rel_has_slot_q) begin
          lists_ok = lists_ok && slot_owned(entry, busy_q, slot_jid_q[entry.out_slot])
              && done_sent_q[entry.out_slot] && filled_sent_q[entry.out_slot]
              && harq_sent_q[entry.out_slot];
          owners[entry.out_slot] = owners[entry.out_slot] + 1'b1;
        end
      end
      seq = released_q[queue] + SEQ_W'(rel_here);

      // head, or its read in flight
      if (u_dut.head_valid_q[queue] || pend_here) begin
        entry = u_dut.head_valid_q[queue] ? list_entry_t'(u_dut.head_q[queue]) : read_word;
        lists_ok = lists_ok && job_matches(entry, queue, seq)
            && slot_owned(entry, busy_q, slot_jid_q[entry.out_slot]);
        if (entry.status == ST_OK) begin
          owners[entry.out_slot] = owners[entry.out_slot] + 1'b1;
        end
        seq = seq + 1'b1;
      end

      // stored entries, of the two queues the wrapper uses
      for (int unsigned step = 0; step < RING_SLOTS; step++) begin
        if (((queue == 0) || (queue == NUM_QUEUES - 1)) && (step < 32'(u_dut.stored_q[queue]))) begin
          position = u_dut.fetch_q[queue] + SLOT_W'(step);
          entry = list_word[queue*RING_SLOTS+32'(position)];
          lists_ok = lists_ok && job_matches(entry, queue, seq)
              && slot_owned(entry, busy_q, slot_jid_q[entry.out_slot]);
          if (entry.status == ST_OK) begin
            owners[entry.out_slot] = owners[entry.out_slot] + 1'b1;
          end
          seq = seq + 1'b1;
        end
      end
    end
  end

  // a busy slot has one job, and its event flags follow the events sent
  always_comb begin
    logic [JID_W:0] harq_jobs;
    slots_ok = 1'b1;
    harq_jobs = '0;
    for (int unsigned slot = 0; slot < OUT_SLOTS; slot++) begin
      slots_ok = slots_ok && (owners[slot] == 8'(busy_q[slot]))
          && (u_dut.eng_done_q[slot] == (busy_q[slot] && done_sent_q[slot] && !rel_owner[slot]))
          && (u_dut.filled_q[slot] == (busy_q[slot] && filled_sent_q[slot] && !rel_owner[slot]));

      // the jobs in flight have distinct identities, so a count closes the match
      if (busy_q[slot] && harq_sent_q[slot] && !rel_owner[slot]) begin
        slots_ok = slots_ok && u_dut.harq_seen_q[slot_jid_q[slot].queue][slot_jid_q[slot].slot];
        harq_jobs = harq_jobs + 1'b1;
      end
    end
    slots_ok = slots_ok && ((JID_W + 1)'($countones(u_dut.harq_seen_q)) == harq_jobs);
  end

  // a ready head is done, and the registered grant picks one ready head
  assign arbiter_ok = ((u_dut.ready_q & ~u_dut.head_valid_q) == '0)
      && ((u_dut.ready_q & ~u_dut.head_done) == '0)
      && ((u_dut.grant_q & ~u_dut.ready_q) == '0)
      && ((u_dut.grant_q & (u_dut.grant_q - 1'b1)) == '0)
      && ((u_dut.ready_q == '0) || (u_dut.grant_q != '0));

  `GDR_PROVE(i_lists, lists_ok)
  `GDR_PROVE(i_slots, slots_ok)
  `GDR_PROVE(i_arbiter, arbiter_ok)

  // each queue releases its jobs once each, in registration order
  `GDR_PROVE(p_in_order, !rel_valid || (rel_cpl.tag == TAG_W'(released_q[rel_cpl.queue])))
  `GDR_PROVE(p_registered, !rel_valid || (released_q[rel_cpl.queue] != registered_q[rel_cpl.queue]))
  `GDR_PROVE(p_identity, !rel_valid || ((rel_jid.queue == rel_cpl.queue)
                                        && (rel_jid.slot == SLOT_W'(released_q[rel_cpl.queue]))))
  `GDR_PROVE(p_slot_done, !rel_valid || !rel_has_slot
                          || (busy_q[rel_slot] && done_sent_q[rel_slot] && filled_sent_q[rel_slot]
                              && harq_sent_q[rel_slot]))

  `GDR_PROVE_COVER(c_out_of_order_done, rel_fire && (rel_cpl.queue == '1) && (released_q[0] != registered_q[0]))
  `GDR_PROVE_COVER(c_second_release, rel_fire && (released_q[0] == SEQ_W'(1)))

endmodule
