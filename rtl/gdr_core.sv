`include "gdr_assert.svh"

module gdr_core
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter bit INLINE = 1'b0,
    parameter int unsigned POOL_PAGE_COUNT = POOL_PAGES,
    parameter int unsigned HARQ_PAGE_COUNT = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // register bus from the bus adapter
    input  logic                  reg_req_valid_i,
    output logic                  reg_req_ready_o,
    input  logic                  reg_req_write_i,
    input  logic [REG_ADDR_W-1:0] reg_req_addr_i,
    input  logic [REG_DATA_W-1:0] reg_req_wdata_i,
    input  logic [           3:0] reg_req_wstrb_i,
    output logic                  reg_rsp_valid_o,
    input  logic                  reg_rsp_ready_i,
    output logic [REG_DATA_W-1:0] reg_rsp_rdata_o,
    output logic                  reg_rsp_error_o,

    // descriptor fetch (LA)
    output logic         desc_rd_req_valid_o,
    input  logic         desc_rd_req_ready_i,
    output gdr_bus_req_t desc_rd_req_o,
    input  logic         desc_rd_data_valid_i,
    output logic         desc_rd_data_ready_o,
    input  gdr_rd_data_t desc_rd_data_i,

    // completion write (LA)
    output logic         cpl_wr_req_valid_o,
    input  logic         cpl_wr_req_ready_i,
    output gdr_bus_req_t cpl_wr_req_o,
    output logic         cpl_wr_data_valid_o,
    input  logic         cpl_wr_data_ready_i,
    output gdr_wr_data_t cpl_wr_data_o,
    input  logic         cpl_wr_rsp_valid_i,
    input  gdr_wr_rsp_t  cpl_wr_rsp_i,

    // llr fetch requests (LA)
    output logic         llr_fetch_req_valid_o,
    input  logic         llr_fetch_req_ready_i,
    output gdr_bus_req_t llr_fetch_req_o,

    // llr beats into the pool (LA fetch engine or IN ingress)
    input  logic                  pool_wr_valid_i,
    output logic                  pool_wr_ready_o,
    input  gdr_jid_t              pool_wr_jid_i,
    input  logic     [ GEN_W-1:0] pool_wr_gen_i,
    input  logic     [BEAT_W-1:0] pool_wr_data_i,
    input  logic     [       5:0] pool_wr_count_i,
    input  logic                  pool_wr_last_i,
    input  logic                  pool_wr_error_i,

    // posted-slot lookup for the ingress (IN)
    input  logic [QUEUE_W-1:0] slot_lookup_queue_i,
    input  logic [ SLOT_W-1:0] slot_lookup_slot_i,
    output logic               slot_lookup_posted_o,
    output logic [  GEN_W-1:0] slot_lookup_gen_o,
    input  logic               ingress_drop_i,

    // decoded output (LA host writes or IN output stream)
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output gdr_out_beat_t out_o,
    input  logic          out_done_valid_i,
    input  logic          out_done_error_i,

    // harq storage back end
    output logic                       hm_rd_req_valid_o,
    input  logic                       hm_rd_req_ready_i,
    output gdr_hm_req_t                hm_rd_req_o,
    input  logic                       hm_rd_data_valid_i,
    output logic                       hm_rd_data_ready_o,
    input  gdr_hm_rdata_t              hm_rd_data_i,
    output logic                       hm_wr_valid_o,
    input  logic                       hm_wr_ready_i,
    output gdr_hm_wdata_t              hm_wr_o,
    input  logic                       hm_wr_ack_valid_i,
    input  logic                       hm_wr_ack_error_i,
    output logic          [ADDR_W-1:0] harq_base_o,

    output logic [NUM_QUEUES-1:0] irq_o
);

  // configuration and queue state
  gdr_queue_cfg_t                                   queue_cfg             [ NUM_QUEUES];
  gdr_queue_status_t                                queue_status          [ NUM_QUEUES];
  logic              [                 CYCLE_W-1:0] quantum;
  logic              [                 CYCLE_W-1:0] fe_quantum;
  logic              [               HARQ_PAGE_W:0] harq_pages;
  logic              [               HARQ_PAGE_W:0] free_pages;
  logic              [               HARQ_PAGE_W:0] harq_pages_usable;
  logic              [                        31:0] drop_count;
  logic                                             doorbell_valid;
  logic              [                 QUEUE_W-1:0] doorbell_queue;
  logic              [                        15:0] doorbell_index;
  logic                                             cpl_ci_valid;
  logic              [                 QUEUE_W-1:0] cpl_ci_queue;
  logic              [                        15:0] cpl_ci_index;
  logic              [              NUM_QUEUES-1:0] flush_req;
  logic              [              NUM_QUEUES-1:0] flush_active;
  logic              [              NUM_QUEUES-1:0] flush_free;
  logic              [              NUM_QUEUES-1:0] harq_idle;
  logic              [              NUM_QUEUES-1:0] irq_status;
  logic                                             win_req_valid;
  logic                                             win_req_ready;
  logic                                             win_req_write;
  logic              [              REG_ADDR_W-1:0] win_req_addr;
  logic              [              REG_DATA_W-1:0] win_req_wdata;
  logic                                             win_rsp_valid;
  logic              [              REG_DATA_W-1:0] win_rsp_rdata;
  logic                                             pool_drop;
  logic              [                 QUEUE_W-1:0] pool_drop_queue;
  logic              [              NUM_QUEUES-1:0] err_cpl_wr;
  logic              [              NUM_QUEUES-1:0] err_desc_rd;
  logic              [              NUM_QUEUES-1:0] err_irq;
  logic              [                   ERR_W-1:0] err_set               [ NUM_QUEUES];

  // descriptors and parsed jobs
  logic                                             desc_valid;
  logic                                             desc_ready;
  gdr_jid_t                                         desc_jid;
  gdr_desc_t                                        desc;
  logic                                             desc_error;
  logic                                             job_valid;
  logic                                             job_ready;
  gdr_job_t                                         job;

  // llr pool
  logic                                             llr_done_valid;
  gdr_jid_t                                         llr_done_jid;
  logic              [                     E_W-1:0] llr_done_count;
  logic                                             llr_done_error;
  logic                                             pool_free_valid;
  gdr_jid_t                                         pool_free_jid;
  logic              [                   GEN_W-1:0] pool_free_gen;
  logic                                             fetch_req_valid;
  logic                                             fetch_req_ready;
  gdr_bus_req_t                                     fetch_req;
  logic                                             pool_rd_req_valid;
  logic                                             pool_rd_req_ready;
  gdr_jid_t                                         pool_rd_req_jid;
  logic                                             pool_rd_valid;
  logic                                             pool_rd_ready;
  logic              [                  BEAT_W-1:0] pool_rd_data;
  logic                                             pool_rd_last;

  // dispatch
  logic                                             harq_req_valid;
  logic                                             harq_req_ready;
  gdr_harq_req_t                                    harq_req;
  logic                                             harq_rsp_valid;
  gdr_harq_rsp_t                                    harq_rsp;
  logic                                             dispatch_valid;
  logic                                             dispatch_ready;
  gdr_dispatch_t                                    dispatch;
  logic                                             register_valid;
  logic                                             register_ready;
  gdr_dispatch_t                                    register_job;

  // harq prefetch ahead of dispatch; the status nets have no reader in the design and are
  // probed by the top-level tests
  gdr_harq_req_t                                    harq_ahead;
  logic signed       [gdr_sched_pkg::DEFICIT_W-1:0] sched_deficit         [ NUM_QUEUES];
  /* verilator lint_off UNUSEDSIGNAL */
  logic              [              NUM_QUEUES-1:0] harq_prefetch_pending;
  logic              [               HARQ_PAGE_W:0] harq_prefetch_pages;
  logic                                             harq_prefetch_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  // front end
  logic                                             pf_hdr_valid;
  logic                                             pf_hdr_ready;
  gdr_harq_pf_hdr_t                                 pf_hdr;
  logic                                             pf_data_valid;
  logic                                             pf_data_ready;
  logic              [                  DATA_W-1:0] pf_data;
  logic                                             wb_valid;
  logic                                             wb_ready;
  gdr_harq_wb_t                                     wb;
  logic                                             loaded_valid;
  logic              [                ENGINE_W-1:0] loaded_engine;
  logic              [                  BANK_W-1:0] loaded_bank;
  gdr_eng_job_t                                     loaded_job;

  // engines
  logic                                             load_valid            [NUM_ENGINES];
  logic              [                  BANK_W-1:0] load_bank             [NUM_ENGINES];
  logic              [                   COL_W-1:0] load_col              [NUM_ENGINES];
  logic                                             load_zero             [NUM_ENGINES];
  logic              [            LANES*POST_W-1:0] load_data             [NUM_ENGINES];
  logic                                             start_valid           [NUM_ENGINES];
  logic                                             start_ready           [NUM_ENGINES];
  logic              [                  BANK_W-1:0] start_bank            [NUM_ENGINES];
  gdr_eng_job_t                                     start_job             [NUM_ENGINES];
  logic                                             done_valid            [NUM_ENGINES];
  gdr_eng_done_t                                    done                  [NUM_ENGINES];
  logic                                             rd_valid              [NUM_ENGINES];
  logic                                             rd_ready              [NUM_ENGINES];
  logic              [              OUT_SLOT_W-1:0] rd_slot               [NUM_ENGINES];
  logic              [                   COL_W-1:0] rd_col                [NUM_ENGINES];
  logic              [                   LANES-1:0] rd_bits               [NUM_ENGINES];
  logic                                             rd_last               [NUM_ENGINES];
  logic                                             bank_free_valid       [NUM_ENGINES];
  logic              [                  BANK_W-1:0] bank_free             [NUM_ENGINES];
  logic                                             engine_busy           [NUM_ENGINES];

  // back end
  logic                                             harq_done_valid;
  logic                                             harq_done_ready;
  gdr_harq_done_t                                   harq_done;
  logic                                             harq_tb_valid;
  logic                                             harq_tb_ready;
  gdr_harq_tb_t                                     harq_tb;
  logic                                             slot_free_valid;
  logic              [              OUT_SLOT_W-1:0] slot_free;
  logic                                             cpl_valid;
  logic                                             cpl_ready;
  gdr_cpl_t                                         cpl;

  // on-chip storage has a fixed page count; the register sizes the card-memory region
  assign harq_pages_usable = INLINE ? (HARQ_PAGE_W + 1)'(HARQ_PAGE_COUNT) : harq_pages;

  // drop counter
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count <= '0;
    end else if (ingress_drop_i || pool_drop) begin
      drop_count <= drop_count + 32'(ingress_drop_i) + 32'(pool_drop);
    end
  end

  // Error events that no completion carries. A HARQ access error is recorded as well,
  // because a flushed job reports FLUSHED in place of ERR_HARQ_BUS.
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      err_set[q] = '0;
      err_set[q][ERR_CPL_WR] = err_cpl_wr[q];
      err_set[q][ERR_DESC_RD] = err_desc_rd[q];
      err_set[q][ERR_HARQ] = harq_done_valid && harq_done_ready && harq_done.error &&
          (harq_done.jid.queue == QUEUE_W'(q));
      err_set[q][ERR_POOL_DROP] = INLINE && pool_drop && (pool_drop_queue == QUEUE_W'(q));
    end
  end

  // register file
  gdr_regs #(
      .LANES (LANES),
      .INLINE(INLINE)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .req_valid_i     (reg_req_valid_i),
      .req_ready_o     (reg_req_ready_o),
      .req_write_i     (reg_req_write_i),
      .req_addr_i      (reg_req_addr_i),
      .req_wdata_i     (reg_req_wdata_i),
      .req_wstrb_i     (reg_req_wstrb_i),
      .rsp_valid_o     (reg_rsp_valid_o),
      .rsp_ready_i     (reg_rsp_ready_i),
      .rsp_rdata_o     (reg_rsp_rdata_o),
      .rsp_error_o     (reg_rsp_error_o),
      .queue_cfg_o     (queue_cfg),
      .quantum_o       (quantum),
      .fe_quantum_o    (fe_quantum),
      .harq_base_o     (harq_base_o),
      .harq_pages_o    (harq_pages),
      .doorbell_valid_o(doorbell_valid),
      .doorbell_queue_o(doorbell_queue),
      .doorbell_index_o(doorbell_index),
      .cpl_ci_valid_o  (cpl_ci_valid),
      .cpl_ci_queue_o  (cpl_ci_queue),
      .cpl_ci_index_o  (cpl_ci_index),
      .flush_req_o     (flush_req),
      .win_req_valid_o (win_req_valid),
      .win_req_ready_i (win_req_ready),
      .win_req_write_o (win_req_write),
      .win_req_addr_o  (win_req_addr),
      .win_req_wdata_o (win_req_wdata),
      .win_rsp_valid_i (win_rsp_valid),
      .win_rsp_rdata_i (win_rsp_rdata),
      .queue_status_i  (queue_status),
      .irq_status_i    (irq_status),
      .drop_count_i    (drop_count),
      .free_pages_i    (free_pages),
      .err_set_i       (err_set),
      .err_irq_o       (err_irq)
  );

  // queues and rings
  gdr_queue_mgr #(
      .INLINE(INLINE)
  ) u_queue_mgr (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .queue_cfg_i         (queue_cfg),
      .doorbell_valid_i    (doorbell_valid),
      .doorbell_queue_i    (doorbell_queue),
      .doorbell_index_i    (doorbell_index),
      .cpl_ci_valid_i      (cpl_ci_valid),
      .cpl_ci_queue_i      (cpl_ci_queue),
      .cpl_ci_index_i      (cpl_ci_index),
      .flush_req_i         (flush_req),
      .win_req_valid_i     (win_req_valid),
      .win_req_ready_o     (win_req_ready),
      .win_req_write_i     (win_req_write),
      .win_req_addr_i      (win_req_addr),
      .win_req_wdata_i     (win_req_wdata),
      .win_rsp_valid_o     (win_rsp_valid),
      .win_rsp_rdata_o     (win_rsp_rdata),
      .queue_status_o      (queue_status),
      .desc_rd_req_valid_o (desc_rd_req_valid_o),
      .desc_rd_req_ready_i (desc_rd_req_ready_i),
      .desc_rd_req_o       (desc_rd_req_o),
      .desc_rd_data_valid_i(desc_rd_data_valid_i),
      .desc_rd_data_ready_o(desc_rd_data_ready_o),
      .desc_rd_data_i      (desc_rd_data_i),
      .cpl_wr_req_valid_o  (cpl_wr_req_valid_o),
      .cpl_wr_req_ready_i  (cpl_wr_req_ready_i),
      .cpl_wr_req_o        (cpl_wr_req_o),
      .cpl_wr_data_valid_o (cpl_wr_data_valid_o),
      .cpl_wr_data_ready_i (cpl_wr_data_ready_i),
      .cpl_wr_data_o       (cpl_wr_data_o),
      .cpl_wr_rsp_valid_i  (cpl_wr_rsp_valid_i),
      .cpl_wr_rsp_i        (cpl_wr_rsp_i),
      .desc_valid_o        (desc_valid),
      .desc_ready_i        (desc_ready),
      .desc_jid_o          (desc_jid),
      .desc_o              (desc),
      .desc_error_o        (desc_error),
      .cpl_valid_i         (cpl_valid),
      .cpl_ready_o         (cpl_ready),
      .cpl_i               (cpl),
      .slot_lookup_queue_i (slot_lookup_queue_i),
      .slot_lookup_slot_i  (slot_lookup_slot_i),
      .slot_lookup_posted_o(slot_lookup_posted_o),
      .slot_lookup_gen_o   (slot_lookup_gen_o),
      .harq_idle_i         (harq_idle),
      .flush_active_o      (flush_active),
      .flush_free_o        (flush_free),
      .irq_status_o        (irq_status),
      .irq_o               (irq_o),
      .err_cpl_wr_o        (err_cpl_wr),
      .err_desc_rd_o       (err_desc_rd),
      .err_irq_i           (err_irq)
  );

  // descriptor checks
  gdr_job_parser #(
      .LANES (LANES),
      .INLINE(INLINE)
  ) u_job_parser (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queue_cfg_i   (queue_cfg),
      .flush_active_i(flush_active),
      .desc_valid_i  (desc_valid),
      .desc_ready_o  (desc_ready),
      .desc_jid_i    (desc_jid),
      .desc_i        (desc),
      .desc_error_i  (desc_error),
      .job_valid_o   (job_valid),
      .job_ready_i   (job_ready),
      .job_o         (job)
  );

  // scheduling and admission
  gdr_sched #(
      .INLINE(INLINE)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .queue_cfg_i      (queue_cfg),
      .quantum_i        (quantum),
      .fe_quantum_i     (fe_quantum),
      .flush_active_i   (flush_active),
      .job_valid_i      (job_valid),
      .job_ready_o      (job_ready),
      .job_i            (job),
      .llr_done_valid_i (llr_done_valid),
      .llr_done_jid_i   (llr_done_jid),
      .llr_done_count_i (llr_done_count),
      .llr_done_error_i (llr_done_error),
      .pool_free_valid_o(pool_free_valid),
      .pool_free_jid_o  (pool_free_jid),
      .pool_free_gen_o  (pool_free_gen),
      .fetch_req_valid_o(fetch_req_valid),
      .fetch_req_ready_i(fetch_req_ready),
      .fetch_req_o      (fetch_req),
      .harq_req_valid_o (harq_req_valid),
      .harq_req_ready_i (harq_req_ready),
      .harq_req_o       (harq_req),
      .harq_rsp_valid_i (harq_rsp_valid),
      .harq_rsp_i       (harq_rsp),
      .dispatch_valid_o (dispatch_valid),
      .dispatch_ready_i (dispatch_ready),
      .dispatch_o       (dispatch),
      .register_valid_o (register_valid),
      .register_ready_i (register_ready),
      .register_o       (register_job),
      .loaded_valid_i   (loaded_valid),
      .loaded_engine_i  (loaded_engine),
      .loaded_bank_i    (loaded_bank),
      .loaded_job_i     (loaded_job),
      .start_valid_o    (start_valid),
      .start_ready_i    (start_ready),
      .start_bank_o     (start_bank),
      .start_job_o      (start_job),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .bank_free_valid_i(bank_free_valid),
      .bank_free_i      (bank_free),
      .slot_free_valid_i(slot_free_valid),
      .slot_free_i      (slot_free),
      .deficit_o        (sched_deficit),
      // the front-end deficits are shown for the unit testbench only
      /* verilator lint_off PINCONNECTEMPTY */
      .fe_deficit_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // llr pool
  gdr_llr_pool #(
      .PAGE_COUNT(POOL_PAGE_COUNT),
      .INLINE    (INLINE)
  ) u_llr_pool (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .queue_cfg_i          (queue_cfg),
      .flush_free_i         (flush_free),
      .wr_valid_i           (pool_wr_valid_i),
      .wr_ready_o           (pool_wr_ready_o),
      .wr_jid_i             (pool_wr_jid_i),
      .wr_gen_i             (pool_wr_gen_i),
      .wr_data_i            (pool_wr_data_i),
      .wr_count_i           (pool_wr_count_i),
      .wr_last_i            (pool_wr_last_i),
      .wr_error_i           (pool_wr_error_i),
      .fetch_req_valid_i    (fetch_req_valid),
      .fetch_req_ready_o    (fetch_req_ready),
      .fetch_req_i          (fetch_req),
      .llr_fetch_req_valid_o(llr_fetch_req_valid_o),
      .llr_fetch_req_ready_i(llr_fetch_req_ready_i),
      .llr_fetch_req_o      (llr_fetch_req_o),
      .done_valid_o         (llr_done_valid),
      .done_jid_o           (llr_done_jid),
      .done_count_o         (llr_done_count),
      .done_error_o         (llr_done_error),
      .free_valid_i         (pool_free_valid),
      .free_jid_i           (pool_free_jid),
      .free_gen_i           (pool_free_gen),
      .rd_req_valid_i       (pool_rd_req_valid),
      .rd_req_ready_o       (pool_rd_req_ready),
      .rd_req_jid_i         (pool_rd_req_jid),
      .rd_valid_o           (pool_rd_valid),
      .rd_ready_i           (pool_rd_ready),
      .rd_data_o            (pool_rd_data),
      .rd_last_o            (pool_rd_last),
      .drop_o               (pool_drop),
      .drop_queue_o         (pool_drop_queue)
  );

  // front end
  gdr_rate_recovery #(
      .LANES(LANES)
  ) u_rate_recovery (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_active_i     (flush_active),
      .dispatch_valid_i   (dispatch_valid),
      .dispatch_ready_o   (dispatch_ready),
      .dispatch_i         (dispatch),
      .pool_rd_req_valid_o(pool_rd_req_valid),
      .pool_rd_req_ready_i(pool_rd_req_ready),
      .pool_rd_req_jid_o  (pool_rd_req_jid),
      .pool_rd_valid_i    (pool_rd_valid),
      .pool_rd_ready_o    (pool_rd_ready),
      .pool_rd_data_i     (pool_rd_data),
      .pool_rd_last_i     (pool_rd_last),
      .pf_hdr_valid_i     (pf_hdr_valid),
      .pf_hdr_ready_o     (pf_hdr_ready),
      .pf_hdr_i           (pf_hdr),
      .pf_data_valid_i    (pf_data_valid),
      .pf_data_ready_o    (pf_data_ready),
      .pf_data_i          (pf_data),
      .wb_valid_o         (wb_valid),
      .wb_ready_i         (wb_ready),
      .wb_o               (wb),
      .load_valid_o       (load_valid),
      .load_bank_o        (load_bank),
      .load_col_o         (load_col),
      .load_zero_o        (load_zero),
      .load_data_o        (load_data),
      .loaded_valid_o     (loaded_valid),
      .loaded_engine_o    (loaded_engine),
      .loaded_bank_o      (loaded_bank),
      .loaded_job_o       (loaded_job)
  );

  // harq manager; jobs are reported as the scheduler accepts and registers them
  assign harq_ahead = '{
          jid: job.jid,
          proc: job.harq_proc,
          cb_index: job.cb_index,
          ndi: job.ndi,
          harq_en: job.harq_en && (job.status == ST_OK),
          bg: job.bg,
          zc: job.zc,
          ncb: job.ncb,
          cb_pages: job.cb_pages
      };

  gdr_harq_mgr #(
      .PAGE_COUNT    (HARQ_PAGE_COUNT),
      .PREFETCH_PAGES(INLINE ? 0 : 24)
  ) u_harq_mgr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .queue_cfg_i       (queue_cfg),
      .harq_pages_i      (harq_pages_usable),
      .flush_free_i      (flush_free),
      .flush_active_i    (flush_active),
      .harq_idle_o       (harq_idle),
      .free_pages_o      (free_pages),
      .ahead_valid_i     (job_valid && job_ready),
      .ahead_i           (harq_ahead),
      .ahead_estimate_i  (job.estimate),
      .gone_valid_i      (register_valid && register_ready),
      .gone_jid_i        (register_job.job.jid),
      .gone_estimate_i   (register_job.job.estimate),
      .ahead_deficit_i   (sched_deficit),
      .ahead_pending_o   (harq_prefetch_pending),
      .ahead_pages_o     (harq_prefetch_pages),
      .ahead_hit_o       (harq_prefetch_hit),
      .req_valid_i       (harq_req_valid),
      .req_ready_o       (harq_req_ready),
      .req_i             (harq_req),
      .rsp_valid_o       (harq_rsp_valid),
      .rsp_o             (harq_rsp),
      .pf_hdr_valid_o    (pf_hdr_valid),
      .pf_hdr_ready_i    (pf_hdr_ready),
      .pf_hdr_o          (pf_hdr),
      .pf_data_valid_o   (pf_data_valid),
      .pf_data_ready_i   (pf_data_ready),
      .pf_data_o         (pf_data),
      .wb_valid_i        (wb_valid),
      .wb_ready_o        (wb_ready),
      .wb_i              (wb),
      .done_valid_o      (harq_done_valid),
      .done_ready_i      (harq_done_ready),
      .done_o            (harq_done),
      .tb_valid_i        (harq_tb_valid),
      .tb_ready_o        (harq_tb_ready),
      .tb_i              (harq_tb),
      .hm_rd_req_valid_o (hm_rd_req_valid_o),
      .hm_rd_req_ready_i (hm_rd_req_ready_i),
      .hm_rd_req_o       (hm_rd_req_o),
      .hm_rd_data_valid_i(hm_rd_data_valid_i),
      .hm_rd_data_ready_o(hm_rd_data_ready_o),
      .hm_rd_data_i      (hm_rd_data_i),
      .hm_wr_valid_o     (hm_wr_valid_o),
      .hm_wr_ready_i     (hm_wr_ready_i),
      .hm_wr_o           (hm_wr_o),
      .hm_wr_ack_valid_i (hm_wr_ack_valid_i),
      .hm_wr_ack_error_i (hm_wr_ack_error_i)
  );

  // decoder engines
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    gdr_ldpc_core #(
        .LANES(LANES)
    ) u_ldpc_core (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .load_valid_i     (load_valid[engine]),
        .load_bank_i      (load_bank[engine]),
        .load_col_i       (load_col[engine]),
        .load_zero_i      (load_zero[engine]),
        .load_data_i      (load_data[engine]),
        .start_valid_i    (start_valid[engine]),
        .start_ready_o    (start_ready[engine]),
        .start_bank_i     (start_bank[engine]),
        .start_job_i      (start_job[engine]),
        .done_valid_o     (done_valid[engine]),
        .done_o           (done[engine]),
        .rd_valid_o       (rd_valid[engine]),
        .rd_ready_i       (rd_ready[engine]),
        .rd_slot_o        (rd_slot[engine]),
        .rd_col_o         (rd_col[engine]),
        .rd_bits_o        (rd_bits[engine]),
        .rd_last_o        (rd_last[engine]),
        .bank_free_valid_o(bank_free_valid[engine]),
        .bank_free_o      (bank_free[engine]),
        .busy_o           (engine_busy[engine])
    );
  end

  // output, crc and completions
  gdr_out_packer #(
      .LANES(LANES)
  ) u_out_packer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_active_i   (flush_active),
      .register_valid_i (register_valid),
      .register_ready_o (register_ready),
      .register_i       (register_job),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .rd_valid_i       (rd_valid),
      .rd_ready_o       (rd_ready),
      .rd_slot_i        (rd_slot),
      .rd_col_i         (rd_col),
      .rd_bits_i        (rd_bits),
      .rd_last_i        (rd_last),
      .harq_done_valid_i(harq_done_valid),
      .harq_done_ready_o(harq_done_ready),
      .harq_done_i      (harq_done),
      .harq_tb_valid_o  (harq_tb_valid),
      .harq_tb_ready_i  (harq_tb_ready),
      .harq_tb_o        (harq_tb),
      .slot_free_valid_o(slot_free_valid),
      .slot_free_o      (slot_free),
      .out_valid_o      (out_valid_o),
      .out_ready_i      (out_ready_i),
      .out_o            (out_o),
      .out_done_valid_i (out_done_valid_i),
      .out_done_error_i (out_done_error_i),
      .cpl_valid_o      (cpl_valid),
      .cpl_ready_i      (cpl_ready),
      .cpl_o            (cpl)
  );

  // readout data only comes from an engine that reports itself busy
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine_check
    `GDR_ASSERT(readout_while_busy, rd_valid[engine] |-> engine_busy[engine])
  end

  `GDR_ASSERT(pool_rd_known, pool_rd_valid |-> !$isunknown(pool_rd_data))
  `GDR_ASSERT_KNOWN(reg_rsp_known, reg_rsp_valid_o)
  `GDR_ASSERT_KNOWN(irq_known, irq_o)

endmodule
