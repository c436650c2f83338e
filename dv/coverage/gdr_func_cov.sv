`include "gdr_assert.svh"

// Cover points of the job space, bound into gdr_core in the coverage builds of
// the top-level suites. Counts are read from the coverage data.
module gdr_func_cov
  import gdr_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  dispatch_valid,
    input logic                  dispatch_ready,
    input gdr_dispatch_t         dispatch,
    input logic                  start_valid   [NUM_ENGINES],
    input logic                  start_ready   [NUM_ENGINES],
    input gdr_eng_job_t          start_job     [NUM_ENGINES],
    input logic                  done_valid    [NUM_ENGINES],
    input gdr_eng_done_t         done          [NUM_ENGINES],
    input logic                  engine_busy   [NUM_ENGINES],
    input logic                  cpl_valid,
    input logic                  cpl_ready,
    input gdr_cpl_t              cpl,
    input logic [NUM_QUEUES-1:0] flush_req,
    input logic [NUM_QUEUES-1:0] flush_active,
    input logic [NUM_QUEUES-1:0] harq_idle
);

  typedef struct packed {
    logic               valid;
    logic               done;
    logic [QUEUE_W-1:0] queue_id;
    logic [CB_W-1:0]    cb_index;
  } slot_t;

  logic dispatch_fire;
  logic cpl_fire;
  gdr_job_t job;

  logic busy_q;
  logic reset_q;
  logic engine_et_q[NUM_ENGINES];
  logic [QUEUE_W-1:0] engine_queue_q[NUM_ENGINES];
  slot_t slot_q[OUT_SLOTS];
  logic [NUM_QUEUES-1:0] reverse_q;
  logic [NUM_QUEUES-1:0][HARQ_PROCS-1:0] first_seen_q;
  logic [NUM_QUEUES-1:0][HARQ_PROCS-1:0] retx_q;
  logic [3:0] first_qm_q[NUM_QUEUES][HARQ_PROCS];
  logic [E_W-1:0] first_e_q[NUM_QUEUES][HARQ_PROCS];

  assign dispatch_fire = dispatch_valid && dispatch_ready;
  assign cpl_fire = cpl_valid && cpl_ready;
  assign job = dispatch.job;

  // job space at dispatch
  for (genvar bg = 0; bg < 2; bg++) begin : g_bg
    for (genvar ils = 0; ils < 8; ils++) begin : g_zc_class
      `GDR_COVER(c_zc_class, dispatch_fire && (job.bg == gdr_bg_e'(bg)) && (job.ils == ILS_W'(ils)))
    end
    `GDR_COVER(c_zc_largest, dispatch_fire && (job.bg == gdr_bg_e'(bg)) && (job.zc == ZC_W'(LANES_MAX)))
  end

  for (genvar qm = 1; qm <= 8; qm++) begin : g_qm
    if (qm == 1 || qm == 2 || qm == 4 || qm == 6 || qm == 8) begin : g_used
      `GDR_COVER(c_qm, dispatch_fire && (job.qm == 4'(qm)))
    end
  end

  for (genvar rv = 0; rv < 4; rv++) begin : g_rv
    `GDR_COVER(c_rv, dispatch_fire && (job.rv == 2'(rv)))
  end

  `GDR_COVER(c_harq_off, dispatch_fire && !job.harq_en)
  `GDR_COVER(c_harq_none, dispatch_fire && job.harq_en && (dispatch.harq_act == HARQ_NONE))
  `GDR_COVER(c_harq_combine, dispatch_fire && (dispatch.harq_act == HARQ_COMBINE))
  `GDR_COVER(c_harq_append, dispatch_fire && (dispatch.harq_act == HARQ_APPEND))
  `GDR_COVER(c_new_data_flush, dispatch_fire && job.harq_en && job.ndi && (job.rv != 2'd0))
  `GDR_COVER(c_multi_cb, dispatch_fire && (job.cb_count > CB_W'(1)))
  `GDR_COVER(c_limited_buffer, dispatch_fire && (job.ncb < NCB_W'(job.zc) * NCB_W'(job.bg == BG1 ? 66 : 50)))

  // early termination, seen at the end of each decode
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    always_ff @(posedge clk_i) begin
      if (start_valid[engine] && start_ready[engine]) begin
        engine_et_q[engine] <= start_job[engine].et_en;
        engine_queue_q[engine] <= start_job[engine].jid.queue;
      end
    end

    `GDR_COVER(c_et_stop, done_valid[engine] && engine_et_q[engine] && done[engine].converged)
    `GDR_COVER(c_et_cap, done_valid[engine] && engine_et_q[engine] && !done[engine].converged)
    `GDR_COVER(c_et_off, done_valid[engine] && !engine_et_q[engine])
  end

  // completion status
  for (genvar status = 0; status <= 17; status++) begin : g_status
    `GDR_COVER(c_status, cpl_fire && (cpl.status == gdr_status_e'(status)))
  end
  `GDR_COVER(c_cb_crc_fail, cpl_fire && (cpl.status == ST_OK) && !cpl.cb_crc_ok)
  `GDR_COVER(c_tb_crc_pass, cpl_fire && cpl.tb_last && cpl.tb_crc_ok)
  `GDR_COVER(c_tb_crc_fail, cpl_fire && (cpl.status == ST_OK) && cpl.tb_last && !cpl.tb_crc_ok)
  `GDR_COVER(c_harq_not_stored, cpl_fire && (cpl.status == ST_OK) && !cpl.harq_stored)

  // flush and reset
  `GDR_COVER(c_flush, |flush_req)
  `GDR_COVER(c_flush_engine_busy, |flush_active && (engine_busy[0] || engine_busy[1]))

  // reset is sampled without the disable, so the covers see it
  always_ff @(posedge clk_i) begin
    busy_q  <= engine_busy[0] || engine_busy[1];
    reset_q <= rst_ni;
  end

  c_reset_release : cover property (@(posedge clk_i) rst_ni && !reset_q);
  c_reset_under_traffic : cover property (@(posedge clk_i) !rst_ni && reset_q && busy_q);

  // corner case: rv3 with E above Ncb and fillers inside the circular buffer
  `GDR_COVER(c_corner_rv3_repeat_filler, dispatch_fire && (job.rv == 2'd3) && (NCB_W'(job.e) > job.ncb)
                                         && (job.filler != '0) && (job.filler_start < job.ncb))

  // corner case: a retransmission with a different Qm or E than the first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q <= '0;
    end else if (dispatch_fire && job.harq_en && (job.cb_index == '0)) begin
      if (dispatch.harq_act == HARQ_APPEND) begin
        first_seen_q[job.jid.queue][job.harq_proc] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dispatch_fire && job.harq_en && (job.cb_index == '0) && (dispatch.harq_act == HARQ_APPEND)) begin
      first_qm_q[job.jid.queue][job.harq_proc] <= job.qm;
      first_e_q[job.jid.queue][job.harq_proc]  <= job.e;
    end
  end

  `GDR_COVER(c_corner_retx_other_qm_e,
             dispatch_fire && (dispatch.harq_act == HARQ_COMBINE) && (job.cb_index == '0)
             && first_seen_q[job.jid.queue][job.harq_proc]
             && ((first_qm_q[job.jid.queue][job.harq_proc] != job.qm)
                 || (first_e_q[job.jid.queue][job.harq_proc] != job.e)))

  // corner case: a queue flushed with blocks in both engines and a HARQ access pending
  logic flush_both_engines;

  always_comb begin
    flush_both_engines = 1'b0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      if (flush_active[queue] && (engine_queue_q[0] == QUEUE_W'(queue))
          && (engine_queue_q[1] == QUEUE_W'(queue)) && !harq_idle[queue]) begin
        flush_both_engines = 1'b1;
      end
    end
  end

  `GDR_COVER(c_corner_flush_both_engines, flush_both_engines && engine_busy[0] && engine_busy[1])

  // corner case: a transport block whose last code block finishes before an
  // earlier one and fails its transport-block CRC
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < OUT_SLOTS; slot++) begin
        slot_q[slot] <= '0;
      end
      reverse_q <= '0;
    end else begin
      if (dispatch_fire) begin
        slot_q[dispatch.out_slot] <= '{valid: 1'b1, done: 1'b0, queue_id: job.jid.queue,
                                       cb_index: job.cb_index};
      end
      for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
        if (done_valid[engine]) begin
          slot_q[done[engine].out_slot].done <= 1'b1;
          for (int unsigned slot = 0; slot < OUT_SLOTS; slot++) begin
            if (slot_q[slot].valid && !slot_q[slot].done
                && (slot_q[slot].queue_id == slot_q[done[engine].out_slot].queue_id)
                && (slot_q[slot].cb_index < slot_q[done[engine].out_slot].cb_index)) begin
              reverse_q[slot_q[done[engine].out_slot].queue_id] <= 1'b1;
            end
          end
        end
      end
      if (cpl_fire && cpl.tb_last) begin
        reverse_q[cpl.queue] <= 1'b0;
      end
    end
  end

  `GDR_COVER(c_corner_reverse_tb_crc_fail,
             cpl_fire && (cpl.status == ST_OK) && cpl.tb_last && !cpl.tb_crc_ok && reverse_q[cpl.queue])

  // corner case: a retransmission that needs more pages than remain in its quota. A
  // transmission whose first block combines is a retransmission, and a later block of it
  // that gets no pages was refused for the quota or the pool.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retx_q <= '0;
    end else if (dispatch_fire && job.harq_en && (job.cb_index == '0)) begin
      retx_q[job.jid.queue][job.harq_proc] <= (dispatch.harq_act == HARQ_COMBINE);
    end
  end

  `GDR_COVER(c_corner_retx_over_quota,
             dispatch_fire && job.harq_en && (job.cb_index != '0) && (dispatch.harq_act == HARQ_NONE)
             && retx_q[job.jid.queue][job.harq_proc])
  `GDR_COVER(c_retx_not_stored,
             cpl_fire && (cpl.status == ST_OK) && !cpl.harq_stored && (cpl.iterations != '0))

endmodule

bind gdr_core gdr_func_cov u_func_cov (.*);
