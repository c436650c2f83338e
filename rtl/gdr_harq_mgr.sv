`include "gdr_assert.svh"

module gdr_harq_mgr
  import gdr_pkg::*;
  import gdr_sched_pkg::DEFICIT_W;
#(
    parameter int unsigned PAGE_COUNT = 1024,
    parameter int unsigned NUM_CTX = 16,
    // prefetch buffer ahead of dispatch, none when the storage answers within a few cycles
    parameter int unsigned PREFETCH_PAGES = 24,
    parameter int unsigned AHEAD_ENTRIES = 8,
    parameter int unsigned AHEAD_PER_QUEUE = 4
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  gdr_queue_cfg_t                  queue_cfg_i   [NUM_QUEUES],
    input  logic           [ HARQ_PAGE_W:0] harq_pages_i,
    input  logic           [NUM_QUEUES-1:0] flush_free_i,
    input  logic           [NUM_QUEUES-1:0] flush_active_i,
    output logic           [NUM_QUEUES-1:0] harq_idle_o,
    output logic           [ HARQ_PAGE_W:0] free_pages_o,

    // jobs entering and leaving the scheduler, and its engine deficits
    input  logic                           ahead_valid_i,
    input  gdr_harq_req_t                  ahead_i,
    input  logic          [   CYCLE_W-1:0] ahead_estimate_i,
    input  logic                           gone_valid_i,
    input  gdr_jid_t                       gone_jid_i,
    input  logic          [   CYCLE_W-1:0] gone_estimate_i,
    input  logic signed   [ DEFICIT_W-1:0] ahead_deficit_i [NUM_QUEUES],
    output logic          [NUM_QUEUES-1:0] ahead_pending_o,
    output logic          [ HARQ_PAGE_W:0] ahead_pages_o,
    output logic                           ahead_hit_o,

    // reservation at dispatch
    input  logic          req_valid_i,
    output logic          req_ready_o,
    input  gdr_harq_req_t req_i,
    output logic          rsp_valid_o,
    output gdr_harq_rsp_t rsp_o,

    // prefetch to the front end
    output logic                          pf_hdr_valid_o,
    input  logic                          pf_hdr_ready_i,
    output gdr_harq_pf_hdr_t              pf_hdr_o,
    output logic                          pf_data_valid_o,
    input  logic                          pf_data_ready_i,
    output logic             [DATA_W-1:0] pf_data_o,

    // write-back from the front end
    input  logic         wb_valid_i,
    output logic         wb_ready_o,
    input  gdr_harq_wb_t wb_i,

    // completion and transport block end, output packer
    output logic           done_valid_o,
    input  logic           done_ready_i,
    output gdr_harq_done_t done_o,
    input  logic           tb_valid_i,
    output logic           tb_ready_o,
    input  gdr_harq_tb_t   tb_i,

    // storage back end
    output logic          hm_rd_req_valid_o,
    input  logic          hm_rd_req_ready_i,
    output gdr_hm_req_t   hm_rd_req_o,
    input  logic          hm_rd_data_valid_i,
    output logic          hm_rd_data_ready_o,
    input  gdr_hm_rdata_t hm_rd_data_i,
    output logic          hm_wr_valid_o,
    input  logic          hm_wr_ready_i,
    output gdr_hm_wdata_t hm_wr_o,
    input  logic          hm_wr_ack_valid_i,
    input  logic          hm_wr_ack_error_i
);

  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned COUNT_W = HARQ_PAGE_W + 1;
  localparam int unsigned DONE_DEPTH = 2;
  localparam int unsigned BUF_W = (PREFETCH_PAGES > 1) ? $clog2(PREFETCH_PAGES) : 1;

  logic [HARQ_PAGE_W:0] quota[NUM_QUEUES];

  // job table
  logic [NUM_CTX-1:0] ctx_valid;
  gdr_jid_t ctx_jid[NUM_CTX];
  logic [PROC_W-1:0] ctx_proc[NUM_CTX];
  gdr_harq_act_e ctx_act[NUM_CTX];
  logic [CB_PAGE_W-1:0] ctx_pages[NUM_CTX];
  logic [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] ctx_page[NUM_CTX];
  logic [NUM_CTX-1:0] ctx_stale;
  logic [NUM_CTX-1:0] ctx_dropped;
  logic [NUM_CTX-1:0] ctx_error;
  logic [MAX_CB_PAGES-1:0] ctx_written[NUM_CTX];
  logic free_valid;
  logic [CTX_W-1:0] free_ctx;
  logic finish_valid;
  logic [CTX_W-1:0] finish_ctx;
  logic [NUM_QUEUES-1:0] queue_busy;
  logic [QUEUE_W-1:0] match_queue;
  logic [PROC_W-1:0] match_proc;
  logic [NUM_CTX-1:0] match_mask;
  logic [CTX_W-1:0] wait_ctx;
  logic wait_older;

  // table engine
  logic alloc_valid;
  logic [CTX_W-1:0] alloc_ctx;
  gdr_harq_act_e alloc_act;
  logic [CB_PAGE_W-1:0] alloc_pages;
  logic page_wr_valid;
  logic [CB_PAGE_W-1:0] page_wr_slot;
  logic [HARQ_PAGE_W-1:0] page_wr_page;
  logic mark_valid;
  logic [NUM_CTX-1:0] mark_mask;
  logic mark_drop;
  logic release_valid;
  logic [CTX_W-1:0] release_ctx;
  logic res_busy;
  logic [QUEUE_W-1:0] res_queue;
  logic lookup_valid;
  logic [CTX_W-1:0] lookup_ctx;
  logic lookup_ready;
  logic lookup_done;
  logic [MAX_CB_PAGES-1:0] lookup_written;
  logic done_push;
  logic done_space;
  gdr_harq_done_t done_in;
  logic [COUNT_W-1:0] chain_pages;
  logic peek_valid;
  logic peek_ready;
  gdr_harq_req_t peek_req;
  logic peek_page_valid;
  logic peek_done;
  logic [MAX_CB_PAGES-1:0] peek_written;
  logic detach;

  // prefetch buffer
  logic ahead_wait;
  logic [QUEUE_W-1:0] ahead_wait_queue;
  logic [PROC_W-1:0] ahead_wait_proc;
  logic [CB_W-1:0] ahead_wait_cb;
  logic ahead_rd_valid;
  logic ahead_rd_ready;
  logic [HARQ_PAGE_W-1:0] ahead_rd_page;
  logic [BUF_W-1:0] ahead_rd_buf;
  logic ahead_ret_valid;
  logic [BUF_W-1:0] ahead_ret_buf;
  logic ahead_bound;
  logic [MAX_CB_PAGES-1:0] ahead_written;
  logic ahead_take;
  logic ahead_drop;
  logic ahead_data_valid;
  logic ahead_data_ready;
  logic [DATA_W-1:0] ahead_data;
  logic ahead_data_error;
  logic ahead_data_last;
  logic [COUNT_W-1:0] pending_pages;

  // allocator
  logic [QUEUE_W-1:0] check_queue;
  logic [CB_PAGE_W-1:0] check_pages;
  logic check_ok;
  logic charge_valid;
  logic pop;
  logic pop_valid;
  logic [HARQ_PAGE_W-1:0] pop_page;
  logic join_valid;
  logic [QUEUE_W-1:0] join_queue;
  logic [HARQ_PAGE_W-1:0] join_head;
  logic [HARQ_PAGE_W-1:0] join_tail;
  logic [COUNT_W-1:0] join_count;
  logic link_rd_en;
  logic [HARQ_PAGE_W-1:0] link_rd_page;
  logic [HARQ_PAGE_W-1:0] link_rd_next;
  logic link_wr_en;
  logic [HARQ_PAGE_W-1:0] link_wr_page;
  logic [HARQ_PAGE_W-1:0] link_wr_next;
  logic [COUNT_W-1:0] list_count;
  logic [COUNT_W-1:0] fresh_count;

  // job order queues
  logic pf_job_valid;
  logic pf_job_ready;
  logic [CTX_W-1:0] pf_job_ctx;
  logic wb_job_valid;
  logic wb_job_ready;
  logic [CTX_W-1:0] wb_job_ctx;
  logic pf_push_ready;
  logic wb_push_ready;

  // progress events
  logic [NUM_CTX-1:0] pf_done;
  logic [NUM_CTX-1:0] pf_error;
  logic wb_page_valid;
  logic [CTX_W-1:0] wb_page_ctx;
  logic [CB_PAGE_W-1:0] wb_page_slot;
  logic wb_last_valid;
  logic [CTX_W-1:0] wb_last_ctx;
  logic ack_valid;
  logic [CTX_W-1:0] ack_ctx;
  logic ack_error;

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_quota
    assign quota[queue] = queue_cfg_i[queue].harq_quota;
  end

  gdr_harq_alloc #(
      .PAGE_COUNT(PAGE_COUNT)
  ) u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .harq_pages_i  (harq_pages_i),
      .quota_i       (quota),
      .check_queue_i (check_queue),
      .check_pages_i (check_pages),
      .check_ok_o    (check_ok),
      .charge_valid_i(charge_valid),
      .charge_queue_i(check_queue),
      .charge_pages_i(check_pages),
      .pop_i         (pop),
      .pop_valid_o   (pop_valid),
      .pop_page_o    (pop_page),
      .join_valid_i  (join_valid),
      .join_queue_i  (join_queue),
      .join_head_i   (join_head),
      .join_tail_i   (join_tail),
      .join_count_i  (join_count),
      .link_rd_en_o  (link_rd_en),
      .link_rd_page_o(link_rd_page),
      .link_rd_next_i(link_rd_next),
      .link_wr_en_o  (link_wr_en),
      .link_wr_page_o(link_wr_page),
      .link_wr_next_o(link_wr_next),
      .free_pages_o  (free_pages_o),
      .list_count_o  (list_count),
      .fresh_count_o (fresh_count)
  );

  gdr_harq_proc #(
      .PAGE_COUNT(PAGE_COUNT),
      .NUM_CTX   (NUM_CTX)
  ) u_proc (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_free_i     (flush_free_i),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .res_busy_o       (res_busy),
      .res_queue_o      (res_queue),
      .tb_valid_i       (tb_valid_i),
      .tb_ready_o       (tb_ready_o),
      .tb_i             (tb_i),
      .lookup_valid_i   (lookup_valid),
      .lookup_ctx_i     (lookup_ctx),
      .lookup_ready_o   (lookup_ready),
      .lookup_done_o    (lookup_done),
      .lookup_written_o (lookup_written),
      .finish_valid_i   (finish_valid),
      .finish_ctx_i     (finish_ctx),
      .done_space_i     (done_space),
      .done_valid_o     (done_push),
      .done_o           (done_in),
      .free_valid_i     (free_valid),
      .free_ctx_i       (free_ctx),
      .ctx_jid_i        (ctx_jid),
      .ctx_proc_i       (ctx_proc),
      .ctx_act_i        (ctx_act),
      .ctx_pages_i      (ctx_pages),
      .ctx_page_i       (ctx_page),
      .ctx_stale_i      (ctx_stale),
      .ctx_dropped_i    (ctx_dropped),
      .ctx_error_i      (ctx_error),
      .ctx_written_i    (ctx_written),
      .match_queue_o    (match_queue),
      .match_proc_o     (match_proc),
      .match_mask_i     (match_mask),
      .alloc_valid_o    (alloc_valid),
      .alloc_ctx_o      (alloc_ctx),
      .alloc_act_o      (alloc_act),
      .alloc_pages_o    (alloc_pages),
      .page_wr_valid_o  (page_wr_valid),
      .page_wr_slot_o   (page_wr_slot),
      .page_wr_page_o   (page_wr_page),
      .mark_valid_o     (mark_valid),
      .mark_mask_o      (mark_mask),
      .mark_drop_o      (mark_drop),
      .release_valid_o  (release_valid),
      .release_ctx_o    (release_ctx),
      .check_queue_o    (check_queue),
      .check_pages_o    (check_pages),
      .check_ok_i       (check_ok),
      .charge_valid_o   (charge_valid),
      .pop_o            (pop),
      .pop_valid_i      (pop_valid),
      .pop_page_i       (pop_page),
      .join_valid_o     (join_valid),
      .join_queue_o     (join_queue),
      .join_head_o      (join_head),
      .join_tail_o      (join_tail),
      .join_count_o     (join_count),
      .link_rd_en_i     (link_rd_en),
      .link_rd_page_i   (link_rd_page),
      .link_rd_next_o   (link_rd_next),
      .link_wr_en_i     (link_wr_en),
      .link_wr_page_i   (link_wr_page),
      .link_wr_next_i   (link_wr_next),
      .peek_valid_i     (peek_valid),
      .peek_ready_o     (peek_ready),
      .peek_i           (peek_req),
      .peek_page_valid_o(peek_page_valid),
      .peek_done_o      (peek_done),
      .peek_written_o   (peek_written),
      .detach_o         (detach),
      .chain_pages_o    (chain_pages),
      .pending_pages_o  (pending_pages)
  );

  gdr_harq_inflight #(
      .NUM_CTX(NUM_CTX)
  ) u_inflight (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid),
      .alloc_ctx_i    (alloc_ctx),
      .alloc_jid_i    (req_i.jid),
      .alloc_proc_i   (req_i.proc),
      .alloc_cb_i     (req_i.cb_index),
      .alloc_act_i    (alloc_act),
      .alloc_pages_i  (alloc_pages),
      .page_wr_valid_i(page_wr_valid),
      .page_wr_ctx_i  (alloc_ctx),
      .page_wr_slot_i (page_wr_slot),
      .page_wr_page_i (page_wr_page),
      .mark_valid_i   (mark_valid),
      .mark_mask_i    (mark_mask),
      .mark_drop_i    (mark_drop),
      .release_valid_i(release_valid),
      .release_ctx_i  (release_ctx),
      .pf_done_i      (pf_done),
      .pf_error_i     (pf_error),
      .wb_page_valid_i(wb_page_valid),
      .wb_page_ctx_i  (wb_page_ctx),
      .wb_page_slot_i (wb_page_slot),
      .wb_last_valid_i(wb_last_valid),
      .wb_last_ctx_i  (wb_last_ctx),
      .ack_valid_i    (ack_valid),
      .ack_ctx_i      (ack_ctx),
      .ack_error_i    (ack_error),
      .match_queue_i  (match_queue),
      .match_proc_i   (match_proc),
      .match_mask_o   (match_mask),
      .wait_ctx_i     (wait_ctx),
      .wait_o         (wait_older),
      .ahead_queue_i  (ahead_wait_queue),
      .ahead_proc_i   (ahead_wait_proc),
      .ahead_cb_i     (ahead_wait_cb),
      .ahead_wait_o   (ahead_wait),
      .free_valid_o   (free_valid),
      .free_ctx_o     (free_ctx),
      .finish_valid_o (finish_valid),
      .finish_ctx_o   (finish_ctx),
      .queue_busy_o   (queue_busy),
      .valid_o        (ctx_valid),
      .jid_o          (ctx_jid),
      .proc_o         (ctx_proc),
      .act_o          (ctx_act),
      .pages_o        (ctx_pages),
      .page_o         (ctx_page),
      .stale_o        (ctx_stale),
      .dropped_o      (ctx_dropped),
      .error_o        (ctx_error),
      .written_o      (ctx_written)
  );

  // dispatch order for the prefetch and the write-back
  gdr_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(NUM_CTX)
  ) u_pf_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(alloc_valid),
      .push_ready_o(pf_push_ready),
      .push_data_i (alloc_ctx),
      .pop_valid_o (pf_job_valid),
      .pop_ready_i (pf_job_ready),
      .pop_data_o  (pf_job_ctx),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gdr_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(NUM_CTX)
  ) u_wb_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(alloc_valid),
      .push_ready_o(wb_push_ready),
      .push_data_i (alloc_ctx),
      .pop_valid_o (wb_job_valid),
      .pop_ready_i (wb_job_ready),
      .pop_data_o  (wb_job_ctx),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gdr_harq_prefetch #(
      .NUM_CTX(NUM_CTX),
      .BUF_W  (BUF_W)
  ) u_prefetch (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .flush_active_i    (flush_active_i),
      .job_valid_i       (pf_job_valid),
      .job_ready_o       (pf_job_ready),
      .job_ctx_i         (pf_job_ctx),
      .ctx_jid_i         (ctx_jid),
      .ctx_act_i         (ctx_act),
      .ctx_page_i        (ctx_page),
      .ctx_dropped_i     (ctx_dropped),
      .wait_ctx_o        (wait_ctx),
      .wait_i            (wait_older),
      .lookup_valid_o    (lookup_valid),
      .lookup_ctx_o      (lookup_ctx),
      .lookup_ready_i    (lookup_ready),
      .lookup_done_i     (lookup_done),
      .lookup_written_i  (lookup_written),
      .pf_hdr_valid_o    (pf_hdr_valid_o),
      .pf_hdr_ready_i    (pf_hdr_ready_i),
      .pf_hdr_o          (pf_hdr_o),
      .pf_data_valid_o   (pf_data_valid_o),
      .pf_data_ready_i   (pf_data_ready_i),
      .pf_data_o         (pf_data_o),
      .hm_rd_req_valid_o (hm_rd_req_valid_o),
      .hm_rd_req_ready_i (hm_rd_req_ready_i),
      .hm_rd_req_o       (hm_rd_req_o),
      .hm_rd_data_valid_i(hm_rd_data_valid_i),
      .hm_rd_data_ready_o(hm_rd_data_ready_o),
      .hm_rd_data_i      (hm_rd_data_i),
      .ahead_rd_valid_i  (ahead_rd_valid),
      .ahead_rd_ready_o  (ahead_rd_ready),
      .ahead_rd_page_i   (ahead_rd_page),
      .ahead_rd_buf_i    (ahead_rd_buf),
      .ahead_ret_valid_o (ahead_ret_valid),
      .ahead_ret_buf_o   (ahead_ret_buf),
      .ahead_bound_i     (ahead_bound),
      .ahead_written_i   (ahead_written),
      .ahead_take_o      (ahead_take),
      .ahead_drop_o      (ahead_drop),
      .ahead_data_valid_i(ahead_data_valid),
      .ahead_data_ready_o(ahead_data_ready),
      .ahead_data_i      (ahead_data),
      .ahead_data_error_i(ahead_data_error),
      .ahead_data_last_i (ahead_data_last),
      .done_o            (pf_done),
      .error_o           (pf_error)
  );

  gdr_harq_wb #(
      .NUM_CTX(NUM_CTX)
  ) u_wb (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_active_i   (flush_active_i),
      .job_valid_i      (wb_job_valid),
      .job_ready_o      (wb_job_ready),
      .job_ctx_i        (wb_job_ctx),
      .ctx_jid_i        (ctx_jid),
      .ctx_act_i        (ctx_act),
      .ctx_page_i       (ctx_page),
      .ctx_dropped_i    (ctx_dropped),
      .ctx_error_i      (ctx_error),
      .wb_valid_i       (wb_valid_i),
      .wb_ready_o       (wb_ready_o),
      .wb_i             (wb_i),
      .hm_wr_valid_o    (hm_wr_valid_o),
      .hm_wr_ready_i    (hm_wr_ready_i),
      .hm_wr_o          (hm_wr_o),
      .hm_wr_ack_valid_i(hm_wr_ack_valid_i),
      .hm_wr_ack_error_i(hm_wr_ack_error_i),
      .page_valid_o     (wb_page_valid),
      .page_ctx_o       (wb_page_ctx),
      .page_slot_o      (wb_page_slot),
      .last_valid_o     (wb_last_valid),
      .last_ctx_o       (wb_last_ctx),
      .ack_valid_o      (ack_valid),
      .ack_ctx_o        (ack_ctx),
      .ack_error_o      (ack_error)
  );

  // completions to the output packer
  gdr_fifo #(
      .WIDTH($bits(gdr_harq_done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(done_push),
      .push_ready_o(done_space),
      .push_data_i (done_in),
      .pop_valid_o (done_valid_o),
      .pop_ready_i (done_ready_i),
      .pop_data_o  (done_o),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  if (PREFETCH_PAGES != 0) begin : g_ahead
    gdr_harq_ahead #(
        .NUM_CTX  (NUM_CTX),
        .PAGES    (PREFETCH_PAGES),
        .ENTRIES  (AHEAD_ENTRIES),
        .PER_QUEUE(AHEAD_PER_QUEUE)
    ) u_ahead (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .flush_active_i   (flush_active_i),
        .deficit_i        (ahead_deficit_i),
        .accept_valid_i   (ahead_valid_i),
        .accept_i         (ahead_i),
        .accept_estimate_i(ahead_estimate_i),
        .gone_valid_i     (gone_valid_i),
        .gone_jid_i       (gone_jid_i),
        .gone_estimate_i  (gone_estimate_i),
        .wait_queue_o     (ahead_wait_queue),
        .wait_proc_o      (ahead_wait_proc),
        .wait_cb_o        (ahead_wait_cb),
        .wait_i           (ahead_wait),
        .peek_valid_o     (peek_valid),
        .peek_ready_i     (peek_ready),
        .peek_o           (peek_req),
        .peek_page_valid_i(peek_page_valid),
        .peek_page_slot_i (page_wr_slot),
        .peek_page_i      (page_wr_page),
        .peek_done_i      (peek_done),
        .peek_written_i   (peek_written),
        .detach_valid_i   (detach),
        .detach_queue_i   (match_queue),
        .detach_proc_i    (match_proc),
        .res_valid_i      (rsp_valid_o),
        .res_i            (req_i),
        .res_combine_i    ((rsp_o.act == HARQ_COMBINE) && !rsp_o.geom_error),
        .res_ctx_i        (alloc_ctx),
        .rd_valid_o       (ahead_rd_valid),
        .rd_ready_i       (ahead_rd_ready),
        .rd_page_o        (ahead_rd_page),
        .rd_buf_o         (ahead_rd_buf),
        .ret_valid_i      (ahead_ret_valid),
        .ret_buf_i        (ahead_ret_buf),
        .ret_data_i       (hm_rd_data_i.data),
        .ret_error_i      (hm_rd_data_i.error),
        .job_ctx_i        (pf_job_ctx),
        .job_bound_o      (ahead_bound),
        .job_written_o    (ahead_written),
        .take_i           (ahead_take),
        .drop_i           (ahead_drop),
        .data_valid_o     (ahead_data_valid),
        .data_ready_i     (ahead_data_ready),
        .data_o           (ahead_data),
        .data_error_o     (ahead_data_error),
        .data_last_o      (ahead_data_last),
        .pending_o        (ahead_pending_o),
        .pages_o          (ahead_pages_o[BUF_W:0])
    );

    if (HARQ_PAGE_W > BUF_W) begin : g_pages_pad
      assign ahead_pages_o[HARQ_PAGE_W:BUF_W+1] = '0;
    end
  end else begin : g_no_ahead
    logic unused_ahead;
    logic [NUM_QUEUES-1:0] unused_deficit;

    for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_unused_deficit
      assign unused_deficit[queue] = ^ahead_deficit_i[queue];
    end

    assign unused_ahead = ^{ahead_valid_i, ahead_i, ahead_estimate_i, gone_valid_i, gone_jid_i,
                            gone_estimate_i, ahead_wait, detach,
                            peek_ready, peek_page_valid, peek_done, peek_written,
                            ahead_rd_ready, ahead_ret_valid, ahead_ret_buf, ahead_take,
                            ahead_drop, ahead_data_ready};
    assign ahead_wait_queue = '0;
    assign ahead_wait_proc = '0;
    assign ahead_wait_cb = '0;
    assign peek_valid = 1'b0;
    assign peek_req = '0;
    assign ahead_rd_valid = 1'b0;
    assign ahead_rd_page = '0;
    assign ahead_rd_buf = '0;
    assign ahead_bound = 1'b0;
    assign ahead_written = '0;
    assign ahead_data_valid = 1'b0;
    assign ahead_data = '0;
    assign ahead_data_error = 1'b0;
    assign ahead_data_last = 1'b0;
    assign ahead_pending_o = '0;
    assign ahead_pages_o = '0;
  end

  // a dispatched job served from the prefetch buffer
  assign ahead_hit_o = ahead_take;

  // a queue is idle when none of its jobs holds a context or waits for a reservation
  always_comb begin
    harq_idle_o = ~queue_busy;
    if (res_busy) begin
      harq_idle_o[res_queue] = 1'b0;
    end
    if (req_valid_i) begin
      harq_idle_o[req_i.jid.queue] = 1'b0;
    end
  end

  // every page handed out is on the free list, in a chain or parked
  `GDR_ASSERT(pages_conserved, (list_count + chain_pages + pending_pages) == fresh_count)

  `GDR_ASSERT(order_push_ok, alloc_valid |-> (pf_push_ready && wb_push_ready))
  `GDR_ASSERT(done_push_ok, done_push |-> (done_space && ctx_valid[release_ctx]))
  `GDR_ASSERT_HOLD(done_hold, done_valid_o, done_ready_i, done_o)
  `GDR_ASSERT_HOLD(pf_data_hold, pf_data_valid_o, pf_data_ready_i, pf_data_o)
  `GDR_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o)
  `GDR_ASSERT_KNOWN(done_valid_known, done_valid_o)
  `GDR_ASSERT_KNOWN(idle_known, harq_idle_o)

endmodule
