`include "gdr_assert.svh"

// scheduler with flat ports for the C++ testbench
module gdr_sched_tb
  import gdr_pkg::*;
#(
    parameter bit INLINE = 1'b1
) (
    input logic                     clk_i,
    /* verilator lint_off SYNCASYNCNET */
    input logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [ NUM_QUEUES*8-1:0] weight_i,
    input logic [   NUM_QUEUES-1:0] enable_i,
    input logic [ NUM_QUEUES*6-1:0] slot_limit_i,
    input logic [NUM_QUEUES*10-1:0] share_i,
    input logic [      CYCLE_W-1:0] quantum_i,
    input logic [      CYCLE_W-1:0] fe_quantum_i,
    input logic [   NUM_QUEUES-1:0] flush_active_i,

    input  logic                  job_valid_i,
    output logic                  job_ready_o,
    input  logic [     JID_W-1:0] job_jid_i,
    input  logic [           4:0] job_status_i,
    input  logic [       E_W-1:0] job_e_i,
    input  logic [JOB_BEAT_W-1:0] job_beats_i,
    input  logic [   CYCLE_W-1:0] job_estimate_i,
    input  logic [   CYCLE_W-1:0] job_fe_estimate_i,
    input  logic [     TAG_W-1:0] job_tag_i,
    input  logic [      CB_W-1:0] job_cb_index_i,

    input  logic                   llr_done_valid_i,
    input  logic [      JID_W-1:0] llr_done_jid_i,
    input  logic [        E_W-1:0] llr_done_count_i,
    input  logic                   llr_done_error_i,
    output logic                   pool_free_valid_o,
    output logic [      JID_W-1:0] pool_free_jid_o,
    output logic [      GEN_W-1:0] pool_free_gen_o,
    output logic                   fetch_valid_o,
    input  logic                   fetch_ready_i,
    output logic [      JID_W-1:0] fetch_jid_o,
    output logic [BUS_BEATS_W-1:0] fetch_beats_o,
    output logic [        E_W-1:0] fetch_llrs_o,
    output logic [           31:0] fetch_addr_o,

    output logic             harq_req_valid_o,
    input  logic             harq_req_ready_i,
    output logic [JID_W-1:0] harq_req_jid_o,
    input  logic             harq_rsp_valid_i,
    input  logic [      1:0] harq_rsp_act_i,
    input  logic             harq_rsp_geom_error_i,
    input  logic [COL_W-1:0] harq_rsp_cols_i,

    output logic                  dispatch_valid_o,
    input  logic                  dispatch_ready_i,
    output logic                  register_valid_o,
    input  logic                  register_ready_i,
    output logic [     JID_W-1:0] dispatch_jid_o,
    output logic [     TAG_W-1:0] dispatch_tag_o,
    output logic [     JID_W-1:0] register_jid_o,
    output logic [     TAG_W-1:0] register_tag_o,
    output logic [           4:0] register_status_o,
    output logic [  ENGINE_W-1:0] register_engine_o,
    output logic [    BANK_W-1:0] register_bank_o,
    output logic [OUT_SLOT_W-1:0] register_slot_o,
    output logic [           1:0] register_act_o,
    output logic [     COL_W-1:0] register_cols_o,

    input  logic                           loaded_valid_i,
    input  logic [           ENGINE_W-1:0] loaded_engine_i,
    input  logic [             BANK_W-1:0] loaded_bank_i,
    input  logic [              JID_W-1:0] loaded_jid_i,
    output logic [        NUM_ENGINES-1:0] start_valid_o,
    input  logic [        NUM_ENGINES-1:0] start_ready_i,
    output logic [ NUM_ENGINES*BANK_W-1:0] start_bank_o,
    output logic [  NUM_ENGINES*JID_W-1:0] start_jid_o,
    input  logic [        NUM_ENGINES-1:0] done_valid_i,
    input  logic [ NUM_ENGINES*BANK_W-1:0] done_bank_i,
    input  logic [NUM_ENGINES*CYCLE_W-1:0] done_cycles_i,
    input  logic [        NUM_ENGINES-1:0] bank_free_valid_i,
    input  logic [ NUM_ENGINES*BANK_W-1:0] bank_free_i,
    input  logic                           slot_free_valid_i,
    input  logic [         OUT_SLOT_W-1:0] slot_free_i,
    output logic [      NUM_QUEUES*32-1:0] deficit_o,
    output logic [      NUM_QUEUES*32-1:0] fe_deficit_o
);

  gdr_queue_cfg_t              queue_cfg      [ NUM_QUEUES];
  gdr_job_t                    job;
  gdr_bus_req_t                fetch_req;
  gdr_harq_req_t               harq_req;
  gdr_harq_rsp_t               harq_rsp;
  gdr_dispatch_t               dispatch;
  gdr_dispatch_t               register_rec;
  gdr_eng_job_t                loaded_job;
  logic                        start_valid    [NUM_ENGINES];
  logic                        start_ready    [NUM_ENGINES];
  logic           [BANK_W-1:0] start_bank     [NUM_ENGINES];
  gdr_eng_job_t                start_job      [NUM_ENGINES];
  logic                        done_valid     [NUM_ENGINES];
  gdr_eng_done_t               done           [NUM_ENGINES];
  logic                        bank_free_valid[NUM_ENGINES];
  logic           [BANK_W-1:0] bank_free      [NUM_ENGINES];
  logic signed    [      31:0] deficit        [ NUM_QUEUES];
  logic signed    [      31:0] fe_deficit     [ NUM_QUEUES];

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cfg[q] = '0;
      queue_cfg[q].enable = enable_i[q];
      queue_cfg[q].weight = weight_i[q*8+:8];
      queue_cfg[q].slot_limit = slot_limit_i[q*6+:6];
      queue_cfg[q].pool_share = share_i[q*10+:10];
    end
    job = '0;
    job.jid = job_jid_i;
    job.tag = job_tag_i;
    job.cb_index = job_cb_index_i;
    job.status = gdr_status_e'(job_status_i);
    job.e = job_e_i;
    job.beats = job_beats_i;
    job.estimate = job_estimate_i;
    job.fe_estimate = job_fe_estimate_i;
    job.llr_addr = {32'h0, job_tag_i};
    job.harq_proc = job_jid_i[3:0];
    loaded_job = '0;
    loaded_job.jid = loaded_jid_i;
    harq_rsp.act = gdr_harq_act_e'(harq_rsp_act_i);
    harq_rsp.geom_error = harq_rsp_geom_error_i;
    harq_rsp.stored_cols = harq_rsp_cols_i;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      start_ready[engine] = start_ready_i[engine];
      start_valid_o[engine] = start_valid[engine];
      start_bank_o[engine*BANK_W+:BANK_W] = start_bank[engine];
      start_jid_o[engine*JID_W+:JID_W] = start_job[engine].jid;
      done_valid[engine] = done_valid_i[engine];
      done[engine] = '0;
      done[engine].bank = done_bank_i[engine*BANK_W+:BANK_W];
      done[engine].cycles = done_cycles_i[engine*CYCLE_W+:CYCLE_W];
      bank_free_valid[engine] = bank_free_valid_i[engine];
      bank_free[engine] = bank_free_i[engine*BANK_W+:BANK_W];
    end
  end

  gdr_sched #(
      .INLINE(INLINE)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .queue_cfg_i      (queue_cfg),
      .quantum_i        (quantum_i),
      .fe_quantum_i     (fe_quantum_i),
      .flush_active_i   (flush_active_i),
      .job_valid_i      (job_valid_i),
      .job_ready_o      (job_ready_o),
      .job_i            (job),
      .llr_done_valid_i (llr_done_valid_i),
      .llr_done_jid_i   (llr_done_jid_i),
      .llr_done_count_i (llr_done_count_i),
      .llr_done_error_i (llr_done_error_i),
      .pool_free_valid_o(pool_free_valid_o),
      .pool_free_jid_o  (pool_free_jid_o),
      .pool_free_gen_o  (pool_free_gen_o),
      .fetch_req_valid_o(fetch_valid_o),
      .fetch_req_ready_i(fetch_ready_i),
      .fetch_req_o      (fetch_req),
      .harq_req_valid_o (harq_req_valid_o),
      .harq_req_ready_i (harq_req_ready_i),
      .harq_req_o       (harq_req),
      .harq_rsp_valid_i (harq_rsp_valid_i),
      .harq_rsp_i       (harq_rsp),
      .dispatch_valid_o (dispatch_valid_o),
      .dispatch_ready_i (dispatch_ready_i),
      .dispatch_o       (dispatch),
      .register_valid_o (register_valid_o),
      .register_ready_i (register_ready_i),
      .register_o       (register_rec),
      .loaded_valid_i   (loaded_valid_i),
      .loaded_engine_i  (loaded_engine_i),
      .loaded_bank_i    (loaded_bank_i),
      .loaded_job_i     (loaded_job),
      .start_valid_o    (start_valid),
      .start_ready_i    (start_ready),
      .start_bank_o     (start_bank),
      .start_job_o      (start_job),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .bank_free_valid_i(bank_free_valid),
      .bank_free_i      (bank_free),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_i      (slot_free_i),
      .deficit_o        (deficit),
      .fe_deficit_o     (fe_deficit)
  );

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      deficit_o[q*32+:32] = deficit[q];
      fe_deficit_o[q*32+:32] = fe_deficit[q];
    end
  end

  assign fetch_jid_o = fetch_req.tag;
  assign fetch_beats_o = fetch_req.beats;
  assign fetch_llrs_o = fetch_req.llrs;
  assign fetch_addr_o = fetch_req.addr[31:0];
  assign harq_req_jid_o = harq_req.jid;
  assign dispatch_jid_o = dispatch.job.jid;
  assign dispatch_tag_o = dispatch.job.tag;
  assign register_jid_o = register_rec.job.jid;
  assign register_tag_o = register_rec.job.tag;
  assign register_status_o = register_rec.job.status;
  assign register_engine_o = register_rec.engine;
  assign register_bank_o = register_rec.bank;
  assign register_slot_o = register_rec.out_slot;
  assign register_act_o = register_rec.harq_act;
  assign register_cols_o = register_rec.stored_cols;

endmodule
