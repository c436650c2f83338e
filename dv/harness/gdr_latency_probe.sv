// Testbench probe bound into the scheduler. It reports the scheduling events of
// every job to the harness, which splits each job's latency into its parts.
// Pool completions are taken after the scheduler drops the stale ones.
module gdr_latency_probe
  import gdr_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           job_valid_i,
    input gdr_job_t                       job_i,
    input logic                           llr_done_valid_i,
    input gdr_jid_t                       llr_done_jid_i,
    input logic                           head_read_valid_i,
    input gdr_jid_t                       head_read_jid_i,
    input logic          [NUM_QUEUES-1:0] head_valid_i,
    input logic          [NUM_QUEUES-1:0] eligible_i,
    input logic          [NUM_QUEUES-1:0] admit_ok_i,
    input logic          [    SLOT_W-1:0] head_slot_i      [ NUM_QUEUES],
    input logic                           dispatch_valid_i,
    input logic                           dispatch_ready_i,
    input gdr_dispatch_t                  dispatch_i,
    input logic                           register_valid_i,
    input logic                           register_ready_i,
    input gdr_dispatch_t                  register_i,
    input logic                           loaded_valid_i,
    input gdr_eng_job_t                   loaded_job_i,
    input logic                           start_valid_i    [NUM_ENGINES],
    input logic                           start_ready_i    [NUM_ENGINES],
    input gdr_eng_job_t                   start_job_i      [NUM_ENGINES],
    input logic                           done_valid_i     [NUM_ENGINES],
    input gdr_eng_done_t                  done_i           [NUM_ENGINES]
);

  import "DPI-C" function void gdr_latency_event(
    input int kind,
    input int queue_index,
    input int slot,
    input int value
  );

  localparam int EV_ELIGIBLE = 0;
  localparam int EV_DISPATCH = 1;
  localparam int EV_RETIRE = 2;
  localparam int EV_LOADED = 3;
  localparam int EV_START = 4;
  localparam int EV_DONE = 5;
  localparam int EV_PARSED = 6;
  localparam int EV_LLR_DONE = 7;
  localparam int EV_HEAD = 8;

  logic [NUM_QUEUES-1:0] seen_q;
  logic [    SLOT_W-1:0] seen_slot_q[NUM_QUEUES];
  int                    blocked_q  [NUM_QUEUES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        seen_slot_q[q] <= '0;
        blocked_q[q]   <= 0;
      end
    end else begin
      if (job_valid_i) begin
        gdr_latency_event(EV_PARSED, int'(job_i.jid.queue), int'(job_i.jid.slot), 0);
      end
      if (llr_done_valid_i) begin
        gdr_latency_event(EV_LLR_DONE, int'(llr_done_jid_i.queue), int'(llr_done_jid_i.slot), 0);
      end
      if (head_read_valid_i) begin
        gdr_latency_event(EV_HEAD, int'(head_read_jid_i.queue), int'(head_read_jid_i.slot), 0);
      end
      // eligible_i trails the head by a cycle and is still high in the cycle after a take, when
      // head_slot_i already names the next job, so only a valid head counts
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (eligible_i[q] && head_valid_i[q]
            && (!seen_q[q] || (seen_slot_q[q] != head_slot_i[q]))) begin
          gdr_latency_event(EV_ELIGIBLE, q, int'(head_slot_i[q]), 0);
          seen_q[q] <= 1'b1;
          seen_slot_q[q] <= head_slot_i[q];
          blocked_q[q] <= admit_ok_i[q] ? 0 : 1;
        end else if (eligible_i[q] && head_valid_i[q] && !admit_ok_i[q]) begin
          blocked_q[q] <= blocked_q[q] + 1;
        end
      end
      if (dispatch_valid_i && dispatch_ready_i) begin
        gdr_latency_event(EV_DISPATCH, int'(dispatch_i.job.jid.queue),
                          int'(dispatch_i.job.jid.slot), blocked_q[dispatch_i.job.jid.queue]);
      end
      if (register_valid_i && register_ready_i && (register_i.job.status != ST_OK)) begin
        gdr_latency_event(EV_RETIRE, int'(register_i.job.jid.queue), int'(register_i.job.jid.slot),
                          0);
      end
      if (loaded_valid_i) begin
        gdr_latency_event(EV_LOADED, int'(loaded_job_i.jid.queue), int'(loaded_job_i.jid.slot), 0);
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (start_valid_i[engine] && start_ready_i[engine]) begin
          gdr_latency_event(EV_START, int'(start_job_i[engine].jid.queue),
                            int'(start_job_i[engine].jid.slot), engine);
        end
        if (done_valid_i[engine]) begin
          gdr_latency_event(EV_DONE, int'(done_i[engine].jid.queue), int'(done_i[engine].jid.slot),
                            engine);
        end
      end
    end
  end

endmodule

bind gdr_sched gdr_latency_probe u_latency_probe (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_valid_i      (job_take),
    .job_i            (job_i),
    .llr_done_valid_i (llr_done_ok),
    .llr_done_jid_i   (llr_done_jid_i),
    .head_read_valid_i(rf_valid_q),
    .head_read_jid_i  (rf_jid_q),
    .head_valid_i     (head_valid_q),
    .eligible_i       (eligible_q),
    .admit_ok_i       (admit_ok),
    .head_slot_i      (base_q),
    .dispatch_valid_i (dispatch_valid_o),
    .dispatch_ready_i (dispatch_ready_i),
    .dispatch_i       (dispatch_o),
    .register_valid_i (register_valid_o),
    .register_ready_i (register_ready_i),
    .register_i       (register_o),
    .loaded_valid_i   (loaded_valid_i),
    .loaded_job_i     (loaded_job_i),
    .start_valid_i    (start_valid_o),
    .start_ready_i    (start_ready_i),
    .start_job_i      (start_job_o),
    .done_valid_i     (done_valid_i),
    .done_i           (done_i)
);
