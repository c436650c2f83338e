`include "gdr_assert.svh"

module gdr_sched
  import gdr_pkg::*;
  import gdr_sched_pkg::*;
#(
    parameter bit INLINE = 1'b0
) (
    input logic                            clk_i,
    // sampled by disable iff in the hold assertions
    /* verilator lint_off SYNCASYNCNET */
    input logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdr_queue_cfg_t                  queue_cfg_i   [NUM_QUEUES],
    input logic           [   CYCLE_W-1:0] quantum_i,
    input logic           [   CYCLE_W-1:0] fe_quantum_i,
    input logic           [NUM_QUEUES-1:0] flush_active_i,

    // parsed jobs
    input  logic     job_valid_i,
    output logic     job_ready_o,
    input  gdr_job_t job_i,

    // llr pool
    input  logic                     llr_done_valid_i,
    input  gdr_jid_t                 llr_done_jid_i,
    input  logic         [  E_W-1:0] llr_done_count_i,
    input  logic                     llr_done_error_i,
    output logic                     pool_free_valid_o,
    output gdr_jid_t                 pool_free_jid_o,
    output logic         [GEN_W-1:0] pool_free_gen_o,
    output logic                     fetch_req_valid_o,
    input  logic                     fetch_req_ready_i,
    output gdr_bus_req_t             fetch_req_o,

    // harq reservation
    output logic          harq_req_valid_o,
    input  logic          harq_req_ready_i,
    output gdr_harq_req_t harq_req_o,
    input  logic          harq_rsp_valid_i,
    input  gdr_harq_rsp_t harq_rsp_i,

    // dispatch to the front end and registration with the output packer
    output logic          dispatch_valid_o,
    input  logic          dispatch_ready_i,
    output gdr_dispatch_t dispatch_o,
    output logic          register_valid_o,
    input  logic          register_ready_i,
    output gdr_dispatch_t register_o,

    // banks and engines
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

    // engine deficits, for the HARQ prefetch ahead of dispatch
    output logic signed [DEFICIT_W-1:0] deficit_o   [NUM_QUEUES],
    // front-end deficits
    output logic signed [DEFICIT_W-1:0] fe_deficit_o[NUM_QUEUES]
);

  localparam int unsigned JOBS = NUM_QUEUES * RING_SLOTS;
  localparam int unsigned JOB_W = $bits(gdr_job_t);
  localparam int unsigned LLR_REC_W = $bits(gdr_llr_rec_t);

  gdr_sched_state_e                    state_q;
  logic                                ready_q;

  // queues
  logic             [      SLOT_W-1:0] base_q             [NUM_QUEUES];
  logic             [QUEUE_JOBS_W-1:0] count_q            [NUM_QUEUES];
  logic             [  NUM_QUEUES-1:0] head_valid_q;
  logic             [  NUM_QUEUES-1:0] head_busy_q;
  gdr_head_t                           head_q             [NUM_QUEUES];
  logic             [     CYCLE_W-1:0] head_estimate_q    [NUM_QUEUES];
  logic             [     CYCLE_W-1:0] head_fe_estimate_q [NUM_QUEUES];
  logic             [     CYCLE_W-1:0] head_charge        [NUM_QUEUES];
  logic             [     CYCLE_W-1:0] cur_charge_q;
  logic             [        JOBS-1:0] llr_done_q;
  logic             [  NUM_QUEUES-1:0] eligible_q;
  logic             [  NUM_QUEUES-1:0] retire_q;
  gdr_status_e                         retire_status_q    [NUM_QUEUES];
  logic             [  NUM_QUEUES-1:0] considered;
  logic             [  NUM_QUEUES-1:0] backlog;
  logic             [  NUM_QUEUES-1:0] resync_q;
  logic                                job_resync;

  // job and llr records
  logic                                job_take;
  logic                                job_rd_en;
  gdr_jid_t                            job_rd_addr;
  gdr_job_t                            job_rd_data;
  gdr_llr_rec_t                        llr_rd_data;
  gdr_llr_rec_t                        llr_wr_data;
  logic                                llr_done_ok;

  // head refresh
  logic                                refresh;
  logic             [     QUEUE_W-1:0] refresh_queue;
  logic                                fsm_rd;
  logic                                rf_valid_q;
  logic             [     QUEUE_W-1:0] rf_queue_q;
  gdr_jid_t                            rf_jid_q;
  logic                                rf_byp_valid_q;
  gdr_llr_rec_t                        rf_byp_q;

  // decision
  logic                                pick;
  logic                                retire_any;
  logic             [     QUEUE_W-1:0] retire_queue;
  logic             [  NUM_QUEUES-1:0] retire_above_q;
  logic             [  NUM_QUEUES-1:0] retire_pool;
  logic             [  NUM_QUEUES-1:0] retire_grant;
  logic                                grant_valid;
  logic             [     QUEUE_W-1:0] grant_queue;
  logic                                take;
  logic             [     QUEUE_W-1:0] take_queue;
  gdr_jid_t                            take_jid;
  logic             [  NUM_QUEUES-1:0] head_fetched;
  logic                                cur_retire_q;
  gdr_status_e                         cur_status_q;
  gdr_jid_t                            cur_jid_q;
  gdr_job_t                            cur_job_q;
  logic             [    ENGINE_W-1:0] cur_engine_q;
  logic             [      BANK_W-1:0] cur_bank_q;
  logic             [  OUT_SLOT_W-1:0] cur_slot_q;
  logic                                harq_req_valid_q;
  logic                                harq_rsp_take;
  logic                                dispatch_valid_q;
  logic                                register_valid_q;
  gdr_dispatch_t                       record_q;
  logic                                charge_valid;
  logic                                unreserve;
  logic                                release_valid;
  logic             [ JOB_PAGES_W-1:0] release_pages;

  // admission
  logic             [  NUM_QUEUES-1:0] stored_one;
  logic             [  NUM_QUEUES-1:0] sparse;
  logic             [  NUM_QUEUES-1:0] admit_ok;
  logic             [  NUM_QUEUES-1:0] short_of_work;
  logic             [  NUM_QUEUES-1:0] active;
  logic signed      [   DEFICIT_W-1:0] deficit            [NUM_QUEUES];
  logic             [    ENGINE_W-1:0] admit_engine       [NUM_QUEUES];
  logic             [      BANK_W-1:0] admit_bank         [NUM_QUEUES];
  logic             [  OUT_SLOT_W-1:0] admit_slot;
  logic                                correct_valid;
  logic             [     QUEUE_W-1:0] correct_queue;
  logic signed      [CORRECTION_W-1:0] correct_cycles;
  logic                                load_release_valid;
  logic             [     QUEUE_W-1:0] load_release_queue;
  logic             [ JOB_PAGES_W-1:0] load_release_pages;

  function automatic logic [JOB_PAGES_W-1:0] beats_to_pages(input logic [JOB_BEAT_W-1:0] beats);
    return JOB_PAGES_W'((32'(beats) + POOL_PAGE_BEATS - 1) >> 6);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign job_ready_o = ready_q;
  assign job_take = job_valid_i && ready_q;

  // A flush drops descriptors that were never fetched, so the first job after it may skip ring
  // slots. Every earlier job of the queue has completed by then, and the head restarts at the
  // slot of that job. Jobs parsed during the flush were fetched before it and need no restart.
  assign job_resync = job_take && resync_q[job_i.jid.queue] && !flush_active_i[job_i.jid.queue]
                      && (count_q[job_i.jid.queue] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resync_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (flush_active_i[q]) begin
          resync_q[q] <= 1'b1;
        end else if (job_take && (job_i.jid.queue == QUEUE_W'(q))) begin
          resync_q[q] <= 1'b0;
        end
      end
    end
  end

  // A completion that crosses the release of its own job is stale, so it is dropped here.
  assign llr_done_ok = llr_done_valid_i && !(pool_free_valid_o && (pool_free_jid_o == llr_done_jid_i));
  assign llr_wr_data.error = llr_done_error_i;
  assign llr_wr_data.count = llr_done_count_i;

  gdr_ram_1r1w #(
      .WIDTH(JOB_W),
      .DEPTH(JOBS)
  ) u_job_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (job_rd_en),
      .rd_addr_i(job_rd_addr),
      .rd_data_o(job_rd_data),
      .wr_en_i  (job_take),
      .wr_addr_i(job_i.jid),
      .wr_data_i(job_i)
  );

  gdr_ram_1r1w #(
      .WIDTH(LLR_REC_W),
      .DEPTH(JOBS)
  ) u_llr_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (refresh),
      .rd_addr_i(job_rd_addr),
      .rd_data_o(llr_rd_data),
      .wr_en_i  (llr_done_ok),
      .wr_addr_i(llr_done_jid_i),
      .wr_data_i(llr_wr_data)
  );

  // head refresh, lowest queue first
  always_comb begin
    refresh_queue = '0;
    refresh = 1'b0;
    for (int q = NUM_QUEUES - 1; q >= 0; q--) begin
      if (!head_valid_q[q] && !head_busy_q[q] && (count_q[q] != '0)) begin
        refresh = !fsm_rd;
        refresh_queue = QUEUE_W'(q);
      end
    end
  end

  assign fsm_rd = (state_q == SC_READ_JOB);
  assign job_rd_en = fsm_rd || refresh;
  assign job_rd_addr = fsm_rd ? cur_jid_q : gdr_jid_t'({refresh_queue, base_q[refresh_queue]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rf_valid_q <= 1'b0;
      rf_queue_q <= '0;
      rf_jid_q <= '0;
      rf_byp_valid_q <= 1'b0;
      rf_byp_q <= '0;
    end else begin
      rf_valid_q <= refresh;
      if (refresh) begin
        rf_queue_q <= refresh_queue;
        rf_jid_q <= job_rd_addr;
        rf_byp_valid_q <= llr_done_ok && (llr_done_jid_i == job_rd_addr);
        rf_byp_q <= llr_wr_data;
      end
    end
  end

  // queue heads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
      head_busy_q  <= '0;
      llr_done_q   <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        base_q[q] <= '0;
        count_q[q] <= '0;
        head_q[q] <= '0;
        head_estimate_q[q] <= '0;
        head_fe_estimate_q[q] <= '0;
      end
    end else begin
      if (refresh) begin
        head_busy_q[refresh_queue] <= 1'b1;
      end
      if (rf_valid_q) begin
        head_busy_q[rf_queue_q] <= 1'b0;
        head_valid_q[rf_queue_q] <= 1'b1;
        head_q[rf_queue_q].status <= job_rd_data.status;
        head_q[rf_queue_q].e <= job_rd_data.e;
        head_q[rf_queue_q].beats <= job_rd_data.beats;
        head_q[rf_queue_q].generation <= job_rd_data.generation;
        head_estimate_q[rf_queue_q] <= job_rd_data.estimate;
        head_fe_estimate_q[rf_queue_q] <= job_rd_data.fe_estimate;
        head_q[rf_queue_q].llr_done <= llr_done_q[rf_jid_q] || rf_byp_valid_q;
        head_q[rf_queue_q].llr_error <= rf_byp_valid_q ? rf_byp_q.error : llr_rd_data.error;
        head_q[rf_queue_q].llr_count <= rf_byp_valid_q ? rf_byp_q.count : llr_rd_data.count;
      end

      // completions seen after the head was read, including one in the read cycle
      if (llr_done_ok) begin
        llr_done_q[llr_done_jid_i] <= 1'b1;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          if ((llr_done_jid_i.queue == QUEUE_W'(q))
              && (((head_valid_q[q] && !(take && (take_queue == QUEUE_W'(q))))
                   && (llr_done_jid_i.slot == base_q[q]))
                  || (rf_valid_q && (rf_jid_q == llr_done_jid_i)))) begin
            head_q[q].llr_done  <= 1'b1;
            head_q[q].llr_error <= llr_done_error_i;
            head_q[q].llr_count <= llr_done_count_i;
          end
        end
      end

      if (take) begin
        head_valid_q[take_queue] <= 1'b0;
        base_q[take_queue] <= base_q[take_queue] + 1'b1;
        llr_done_q[take_jid] <= 1'b0;
      end
      if (job_resync) begin
        base_q[job_i.jid.queue] <= job_i.jid.slot;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [QUEUE_JOBS_W-1:0] count;
        count = count_q[q];
        if (job_take && (job_i.jid.queue == QUEUE_W'(q))) begin
          count = count + 1'b1;
        end
        if (take && (take_queue == QUEUE_W'(q))) begin
          count = count - 1'b1;
        end
        count_q[q] <= count;
      end
    end
  end

  // head status, one cycle behind the heads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
      retire_q   <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        retire_status_q[q] <= ST_OK;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic present;
        logic llr_bad;
        present = head_valid_q[q] && considered[q];
        llr_bad = head_q[q].llr_done && (head_q[q].llr_error || (head_q[q].llr_count != head_q[q].e));
        eligible_q[q] <= present && !flush_active_i[q] && (head_q[q].status == ST_OK)
                         && head_q[q].llr_done && !llr_bad;
        retire_q[q] <= present && (flush_active_i[q] || (head_q[q].status != ST_OK) || llr_bad);
        if (flush_active_i[q]) begin
          retire_status_q[q] <= ST_FLUSHED;
        end else if (head_q[q].status != ST_OK) begin
          retire_status_q[q] <= head_q[q].status;
        end else if (head_q[q].llr_error) begin
          retire_status_q[q] <= INLINE ? ST_ERR_POOL : ST_ERR_LLR_BUS;
        end else begin
          retire_status_q[q] <= ST_ERR_LLR_COUNT;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      backlog[q] = (count_q[q] != '0);
      stored_one[q] = (count_q[q] == QUEUE_JOBS_W'(1));
    end
  end

  // retires go first, round robin: the lowest retiring queue above the last one, or else the
  // lowest retiring queue
  assign retire_any = (retire_q != '0);
  assign retire_pool = ((retire_q & retire_above_q) != '0) ? (retire_q & retire_above_q) : retire_q;
  assign retire_grant = retire_pool & (~retire_pool + 1'b1);

  always_comb begin
    retire_queue = '0;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (retire_grant[q]) begin
        retire_queue = retire_queue | QUEUE_W'(q);
      end
    end
  end

  assign pick = (state_q == SC_PICK) && !retire_any;
  assign take = (state_q == SC_PICK) && (retire_any || grant_valid);
  assign take_queue = retire_any ? retire_queue : grant_queue;
  assign take_jid = gdr_jid_t'({take_queue, base_q[take_queue]});

  gdr_sched_dwrr u_dwrr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .queue_cfg_i       (queue_cfg_i),
      .quantum_i         (quantum_i),
      .fe_quantum_i      (fe_quantum_i),
      .active_i          (active),
      .eligible_i        (eligible_q),
      .ready_i           (eligible_q & admit_ok),
      .short_of_work_i   (short_of_work),
      .sparse_i          (sparse),
      .pick_i            (pick),
      .grant_valid_o     (grant_valid),
      .grant_queue_o     (grant_queue),
      .charge_valid_i    (charge_valid),
      .charge_queue_i    (cur_jid_q.queue),
      .charge_cycles_i   (cur_charge_q),
      .charge_fe_cycles_i(cur_job_q.fe_estimate),
      .correct_valid_i   (correct_valid),
      .correct_queue_i   (correct_queue),
      .correct_cycles_i  (correct_cycles),
      .deficit_o         (deficit),
      .fe_deficit_o      (fe_deficit_o)
  );

  assign deficit_o = deficit;

  gdr_sched_admit u_admit (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .queue_cfg_i          (queue_cfg_i),
      .head_valid_i         (head_valid_q),
      .stored_any_i         (backlog),
      .stored_one_i         (stored_one),
      .head_estimate_i      (head_estimate_q),
      .head_fe_estimate_i   (head_fe_estimate_q),
      .head_charge_o        (head_charge),
      .sparse_o             (sparse),
      .admit_ok_o           (admit_ok),
      .short_of_work_o      (short_of_work),
      .active_o             (active),
      .admit_engine_o       (admit_engine),
      .admit_bank_o         (admit_bank),
      .admit_slot_o         (admit_slot),
      .parse_valid_i        (job_take),
      .parse_queue_i        (job_i.jid.queue),
      .parse_first_i        (job_i.cb_index == '0),
      .reserve_valid_i      (take && !retire_any),
      .reserve_queue_i      (take_queue),
      .reserve_engine_i     (admit_engine[take_queue]),
      .reserve_bank_i       (admit_bank[take_queue]),
      .reserve_slot_i       (admit_slot),
      .reserve_estimate_i   (head_estimate_q[take_queue]),
      .reserve_charge_i     (head_charge[take_queue]),
      .reserve_fe_estimate_i(head_fe_estimate_q[take_queue]),
      .reserve_pages_i      (INLINE ? '0 : beats_to_pages(head_q[take_queue].beats)),
      .reserve_sparse_i     (sparse[take_queue]),
      .unreserve_valid_i    (unreserve),
      .loaded_valid_i       (loaded_valid_i),
      .loaded_engine_i      (loaded_engine_i),
      .loaded_bank_i        (loaded_bank_i),
      .loaded_job_i         (loaded_job_i),
      .start_valid_o        (start_valid_o),
      .start_ready_i        (start_ready_i),
      .start_bank_o         (start_bank_o),
      .start_job_o          (start_job_o),
      .done_valid_i         (done_valid_i),
      .done_i               (done_i),
      .bank_free_valid_i    (bank_free_valid_i),
      .bank_free_i          (bank_free_i),
      .slot_free_valid_i    (slot_free_valid_i),
      .slot_free_i          (slot_free_i),
      .deficit_i            (deficit),
      .correct_valid_o      (correct_valid),
      .correct_queue_o      (correct_queue),
      .correct_cycles_o     (correct_cycles),
      .pages_release_valid_o(load_release_valid),
      .pages_release_queue_o(load_release_queue),
      .pages_release_pages_o(load_release_pages)
  );

  if (!INLINE) begin : g_fetch
    gdr_sched_fetch u_fetch (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .queue_cfg_i           (queue_cfg_i),
        .flush_active_i        (flush_active_i),
        .job_valid_i           (job_take),
        .job_jid_i             (job_i.jid),
        .job_resync_i          (job_resync),
        .job_ok_i              (job_i.status == ST_OK),
        .job_addr_i            (job_i.llr_addr),
        .job_beats_i           (job_i.beats),
        .job_llrs_i            (job_i.e),
        .take_valid_i          (take),
        .take_jid_i            (take_jid),
        .head_slot_i           (base_q),
        .considered_o          (considered),
        .head_fetched_o        (head_fetched),
        .retire_release_valid_i(release_valid),
        .retire_release_queue_i(cur_jid_q.queue),
        .retire_release_pages_i(release_pages),
        .load_release_valid_i  (load_release_valid),
        .load_release_queue_i  (load_release_queue),
        .load_release_pages_i  (load_release_pages),
        .fetch_req_valid_o     (fetch_req_valid_o),
        .fetch_req_ready_i     (fetch_req_ready_i),
        .fetch_req_o           (fetch_req_o)
    );
  end else begin : g_no_fetch
    assign considered = '1;
    assign head_fetched = '0;
    assign fetch_req_valid_o = 1'b0;
    assign fetch_req_o = '0;

    logic unused_fetch;
    assign unused_fetch = ^{fetch_req_ready_i, release_valid, release_pages, load_release_valid,
                            load_release_queue, load_release_pages, job_resync};
  end

  // One decision at a time is enough because the front end spends far longer on each job.
  assign harq_rsp_take = harq_rsp_valid_i && ((state_q == SC_HARQ_RSP)
                         || ((state_q == SC_HARQ_REQ) && harq_req_ready_i));
  assign charge_valid = harq_rsp_take && !harq_rsp_i.geom_error;
  assign unreserve = harq_rsp_take && harq_rsp_i.geom_error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SC_SETTLE;
      retire_above_q <= '0;
      cur_retire_q <= 1'b0;
      cur_status_q <= ST_OK;
      cur_jid_q <= '0;
      cur_charge_q <= '0;
      cur_job_q <= '0;
      cur_engine_q <= '0;
      cur_bank_q <= '0;
      cur_slot_q <= '0;
      harq_req_valid_q <= 1'b0;
      dispatch_valid_q <= 1'b0;
      register_valid_q <= 1'b0;
      record_q <= '0;
      pool_free_valid_o <= 1'b0;
      pool_free_jid_o <= '0;
      pool_free_gen_o <= '0;
      release_valid <= 1'b0;
      release_pages <= '0;
    end else begin
      pool_free_valid_o <= 1'b0;
      release_valid <= 1'b0;
      if (dispatch_ready_i) begin
        dispatch_valid_q <= 1'b0;
      end
      if (register_ready_i) begin
        register_valid_q <= 1'b0;
      end

      unique case (state_q)
        SC_SETTLE: state_q <= SC_PICK;

        SC_PICK: begin
          if (take) begin
            cur_retire_q <= retire_any;
            cur_status_q <= retire_status_q[take_queue];
            cur_jid_q <= take_jid;
            cur_charge_q <= head_charge[take_queue];
            cur_engine_q <= admit_engine[take_queue];
            cur_bank_q <= admit_bank[take_queue];
            cur_slot_q <= admit_slot;
            if (retire_any) begin
              retire_above_q <= ~(retire_grant | (retire_grant - 1'b1));
              pool_free_valid_o <= 1'b1;
              pool_free_jid_o <= take_jid;
              pool_free_gen_o <= head_q[take_queue].generation;
              release_valid <= ((retire_grant & head_fetched) != '0);
              release_pages <= beats_to_pages(head_q[take_queue].beats);
            end
            state_q <= SC_READ_JOB;
          end
        end

        // the job record is read one cycle after the choice to keep the grant off the RAM address
        SC_READ_JOB: state_q <= SC_LOAD_JOB;

        SC_LOAD_JOB: begin
          cur_job_q <= job_rd_data;
          if (cur_retire_q) begin
            record_q <= '0;
            record_q.job <= job_rd_data;
            record_q.job.status <= cur_status_q;
            register_valid_q <= 1'b1;
            state_q <= SC_PUSH;
          end else begin
            harq_req_valid_q <= 1'b1;
            state_q <= SC_HARQ_REQ;
          end
        end

        SC_HARQ_REQ, SC_HARQ_RSP: begin
          if (harq_req_ready_i) begin
            harq_req_valid_q <= 1'b0;
          end
          if (state_q == SC_HARQ_REQ && harq_req_ready_i) begin
            state_q <= SC_HARQ_RSP;
          end
          if (harq_rsp_take) begin
            record_q.job <= cur_job_q;
            record_q.engine <= cur_engine_q;
            record_q.bank <= cur_bank_q;
            record_q.out_slot <= cur_slot_q;
            record_q.harq_act <= harq_rsp_i.act;
            record_q.stored_cols <= harq_rsp_i.stored_cols;
            register_valid_q <= 1'b1;
            if (harq_rsp_i.geom_error) begin
              record_q.job.status <= ST_ERR_HARQ_GEOM;
              record_q.engine <= '0;
              record_q.bank <= '0;
              record_q.out_slot <= '0;
              record_q.harq_act <= HARQ_NONE;
              record_q.stored_cols <= '0;
              pool_free_valid_o <= 1'b1;
              pool_free_jid_o <= cur_jid_q;
              pool_free_gen_o <= cur_job_q.generation;
              release_valid <= !INLINE;
              release_pages <= beats_to_pages(cur_job_q.beats);
            end else begin
              dispatch_valid_q <= 1'b1;
            end
            state_q <= SC_PUSH;
          end
        end

        SC_PUSH: begin
          if ((!dispatch_valid_q || dispatch_ready_i) && (!register_valid_q || register_ready_i)) begin
            state_q <= SC_SETTLE;
          end
        end

        default: state_q <= SC_SETTLE;
      endcase
    end
  end

  assign harq_req_valid_o = harq_req_valid_q;
  assign harq_req_o.jid = cur_jid_q;
  assign harq_req_o.proc = cur_job_q.harq_proc;
  assign harq_req_o.cb_index = cur_job_q.cb_index;
  assign harq_req_o.ndi = cur_job_q.ndi;
  assign harq_req_o.harq_en = cur_job_q.harq_en;
  assign harq_req_o.bg = cur_job_q.bg;
  assign harq_req_o.zc = cur_job_q.zc;
  assign harq_req_o.ncb = cur_job_q.ncb;
  assign harq_req_o.cb_pages = cur_job_q.cb_pages;

  assign dispatch_valid_o = dispatch_valid_q;
  assign dispatch_o = record_q;
  assign register_valid_o = register_valid_q;
  assign register_o = record_q;

`ifndef SYNTHESIS
  // strict order per queue
  logic [SLOT_W-1:0] expect_slot_q[NUM_QUEUES];
  logic              order_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        expect_slot_q[q] <= '0;
      end
    end else begin
      if (register_valid_o && register_ready_i) begin
        expect_slot_q[register_o.job.jid.queue] <= register_o.job.jid.slot + 1'b1;
      end
      if (job_resync) begin
        expect_slot_q[job_i.jid.queue] <= job_i.jid.slot;
      end
    end
  end

  assign order_ok = (register_o.job.jid.slot == expect_slot_q[register_o.job.jid.queue]);

  `GDR_ASSERT(register_in_queue_order, (register_valid_o && register_ready_i) |-> order_ok)

  logic [SLOT_W-1:0] arrival_slot;

  assign arrival_slot = SLOT_W'(base_q[job_i.jid.queue] + count_q[job_i.jid.queue]);

  `GDR_ASSERT(arrival_in_queue_order,
              (job_take && !job_resync) |-> (job_i.jid.slot == arrival_slot))
`endif

  `GDR_ASSERT(arrival_has_room,
              job_take |-> (count_q[job_i.jid.queue] != QUEUE_JOBS_W'(RING_SLOTS)))
  `GDR_ASSERT(rsp_only_when_waiting, harq_rsp_valid_i |-> harq_rsp_take)
  `GDR_ASSERT(resync_not_on_take, job_resync |-> !(take && (take_queue == job_i.jid.queue)))
  `GDR_ASSERT(dispatch_eligible, (take && !retire_any) |-> eligible_q[take_queue])
  `GDR_ASSERT(retire_one_hot, $onehot0(retire_grant))
  `GDR_ASSERT_HOLD(harq_hold, harq_req_valid_o, harq_req_ready_i, harq_req_o)
  `GDR_ASSERT_HOLD(dispatch_hold, dispatch_valid_o, dispatch_ready_i, dispatch_o)
  `GDR_ASSERT_HOLD(register_hold, register_valid_o, register_ready_i, register_o)
  `GDR_ASSERT_KNOWN(state_known, state_q)
  `GDR_ASSERT_KNOWN(dispatch_valid_known, dispatch_valid_o)
  `GDR_ASSERT_KNOWN(register_valid_known, register_valid_o)

endmodule
