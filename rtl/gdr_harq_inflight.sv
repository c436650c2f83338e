`include "gdr_assert.svh"

module gdr_harq_inflight
  import gdr_pkg::*;
#(
    parameter  int unsigned NUM_CTX = 16,
    localparam int unsigned CTX_W   = $clog2(NUM_CTX)
) (
    input logic clk_i,
    input logic rst_ni,

    // new job, written by the table engine at the end of its reservation
    input logic                          alloc_valid_i,
    input logic          [    CTX_W-1:0] alloc_ctx_i,
    input gdr_jid_t                      alloc_jid_i,
    input logic          [   PROC_W-1:0] alloc_proc_i,
    input logic          [     CB_W-1:0] alloc_cb_i,
    input gdr_harq_act_e                 alloc_act_i,
    input logic          [CB_PAGE_W-1:0] alloc_pages_i,

    input logic                   page_wr_valid_i,
    input logic [      CTX_W-1:0] page_wr_ctx_i,
    input logic [  CB_PAGE_W-1:0] page_wr_slot_i,
    input logic [HARQ_PAGE_W-1:0] page_wr_page_i,

    // chain detached or dropped under these jobs
    input logic               mark_valid_i,
    input logic [NUM_CTX-1:0] mark_mask_i,
    input logic               mark_drop_i,

    input logic             release_valid_i,
    input logic [CTX_W-1:0] release_ctx_i,

    // prefetch and write-back progress
    input logic [  NUM_CTX-1:0] pf_done_i,
    input logic [  NUM_CTX-1:0] pf_error_i,
    input logic                 wb_page_valid_i,
    input logic [    CTX_W-1:0] wb_page_ctx_i,
    input logic [CB_PAGE_W-1:0] wb_page_slot_i,
    input logic                 wb_last_valid_i,
    input logic [    CTX_W-1:0] wb_last_ctx_i,
    input logic                 ack_valid_i,
    input logic [    CTX_W-1:0] ack_ctx_i,
    input logic                 ack_error_i,

    // queries
    input  logic [QUEUE_W-1:0] match_queue_i,
    input  logic [ PROC_W-1:0] match_proc_i,
    output logic [NUM_CTX-1:0] match_mask_o,
    input  logic [  CTX_W-1:0] wait_ctx_i,
    output logic               wait_o,
    input  logic [QUEUE_W-1:0] ahead_queue_i,
    input  logic [ PROC_W-1:0] ahead_proc_i,
    input  logic [   CB_W-1:0] ahead_cb_i,
    output logic               ahead_wait_o,

    output logic                  free_valid_o,
    output logic [     CTX_W-1:0] free_ctx_o,
    output logic                  finish_valid_o,
    output logic [     CTX_W-1:0] finish_ctx_o,
    output logic [NUM_QUEUES-1:0] queue_busy_o,

    // job state
    output logic          [     NUM_CTX-1:0]                  valid_o,
    output gdr_jid_t                                          jid_o    [NUM_CTX],
    output logic          [      PROC_W-1:0]                  proc_o   [NUM_CTX],
    output gdr_harq_act_e                                     act_o    [NUM_CTX],
    output logic          [   CB_PAGE_W-1:0]                  pages_o  [NUM_CTX],
    output logic          [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] page_o   [NUM_CTX],
    output logic          [     NUM_CTX-1:0]                  stale_o,
    output logic          [     NUM_CTX-1:0]                  dropped_o,
    output logic          [     NUM_CTX-1:0]                  error_o,
    output logic          [MAX_CB_PAGES-1:0]                  written_o[NUM_CTX]
);

  localparam int unsigned OUT_W = CB_PAGE_W + 1;

  logic [NUM_CTX-1:0] valid_q;
  logic [NUM_CTX-1:0] pf_done_q;
  logic [NUM_CTX-1:0] wb_done_q;
  logic [NUM_CTX-1:0] stale_q;
  logic [NUM_CTX-1:0] dropped_q;
  logic [NUM_CTX-1:0] error_q;
  logic [NUM_CTX-1:0] older_q[NUM_CTX];
  logic [OUT_W-1:0] outstanding_q[NUM_CTX];
  logic [MAX_CB_PAGES-1:0] written_q[NUM_CTX];
  gdr_jid_t jid_q[NUM_CTX];
  logic [PROC_W-1:0] proc_q[NUM_CTX];
  logic [CB_W-1:0] cb_q[NUM_CTX];
  gdr_harq_act_e act_q[NUM_CTX];
  logic [CB_PAGE_W-1:0] pages_q[NUM_CTX];
  logic [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] page_q[NUM_CTX];

  logic [NUM_CTX-1:0] ready;
  logic [NUM_CTX-1:0] writer;

  // per-job state
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    logic alloc;
    logic release_ctx;
    logic wb_page;
    logic ack;

    assign alloc = alloc_valid_i && (alloc_ctx_i == CTX_W'(ctx));
    assign release_ctx = release_valid_i && (release_ctx_i == CTX_W'(ctx));
    assign wb_page = wb_page_valid_i && (wb_page_ctx_i == CTX_W'(ctx));
    assign ack = ack_valid_i && (ack_ctx_i == CTX_W'(ctx));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[ctx] <= 1'b0;
        pf_done_q[ctx] <= 1'b0;
        wb_done_q[ctx] <= 1'b0;
        stale_q[ctx] <= 1'b0;
        dropped_q[ctx] <= 1'b0;
        error_q[ctx] <= 1'b0;
        older_q[ctx] <= '0;
        outstanding_q[ctx] <= '0;
        written_q[ctx] <= '0;
      end else if (alloc) begin
        valid_q[ctx] <= 1'b1;
        pf_done_q[ctx] <= 1'b0;
        wb_done_q[ctx] <= 1'b0;
        stale_q[ctx] <= 1'b0;
        dropped_q[ctx] <= 1'b0;
        error_q[ctx] <= 1'b0;
        older_q[ctx] <= valid_q & ~(release_valid_i ? NUM_CTX'(1) << release_ctx_i : '0);
        outstanding_q[ctx] <= '0;
        written_q[ctx] <= '0;
      end else begin
        if (release_ctx) begin
          valid_q[ctx] <= 1'b0;
        end
        if (pf_done_i[ctx]) begin
          pf_done_q[ctx] <= 1'b1;
        end
        if (wb_last_valid_i && (wb_last_ctx_i == CTX_W'(ctx))) begin
          wb_done_q[ctx] <= 1'b1;
        end
        if (mark_valid_i && mark_mask_i[ctx]) begin
          stale_q[ctx]   <= 1'b1;
          dropped_q[ctx] <= dropped_q[ctx] || mark_drop_i;
        end
        if (pf_error_i[ctx] || (ack && ack_error_i)) begin
          error_q[ctx] <= 1'b1;
        end
        if (release_valid_i) begin
          older_q[ctx][release_ctx_i] <= 1'b0;
        end
        if (wb_page && !ack) begin
          outstanding_q[ctx] <= outstanding_q[ctx] + 1'b1;
        end else if (ack && !wb_page) begin
          outstanding_q[ctx] <= outstanding_q[ctx] - 1'b1;
        end
        if (wb_page) begin
          written_q[ctx][wb_page_slot_i] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc) begin
        jid_q[ctx] <= alloc_jid_i;
        proc_q[ctx] <= alloc_proc_i;
        cb_q[ctx] <= alloc_cb_i;
        act_q[ctx] <= alloc_act_i;
        pages_q[ctx] <= alloc_pages_i;
      end
      if (page_wr_valid_i && (page_wr_ctx_i == CTX_W'(ctx))) begin
        page_q[ctx][page_wr_slot_i] <= page_wr_page_i;
      end
    end

    assign ready[ctx] = valid_q[ctx] && pf_done_q[ctx] && wb_done_q[ctx]
                     && (outstanding_q[ctx] == '0);
    assign writer[ctx] = valid_q[ctx] && (act_q[ctx] != HARQ_NONE);
    assign match_mask_o[ctx] = valid_q[ctx] && (jid_q[ctx].queue == match_queue_i)
                            && (proc_q[ctx] == match_proc_i);

    assign jid_o[ctx] = jid_q[ctx];
    assign proc_o[ctx] = proc_q[ctx];
    assign act_o[ctx] = act_q[ctx];
    assign pages_o[ctx] = pages_q[ctx];
    assign page_o[ctx] = page_q[ctx];
    assign written_o[ctx] = written_q[ctx];

    `GDR_ASSERT(alloc_when_free, alloc |-> !valid_q[ctx])
    `GDR_ASSERT(release_when_ready, release_ctx |-> ready[ctx])
    `GDR_ASSERT(ack_expected, ack |-> (outstanding_q[ctx] != '0 || wb_page))
    `GDR_ASSERT(slot_in_chain, wb_page |-> (wb_page_slot_i < pages_q[ctx]))
    `GDR_ASSERT(page_written_once, wb_page |-> !written_q[ctx][wb_page_slot_i])
  end

  assign valid_o   = valid_q;
  assign stale_o   = stale_q;
  assign dropped_o = dropped_q;
  assign error_o   = error_q;

  // a prefetch waits for every older job that writes the same code block
  always_comb begin
    wait_o = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (older_q[wait_ctx_i][ctx] && writer[ctx]
          && (jid_q[ctx].queue == jid_q[wait_ctx_i].queue)
          && (proc_q[ctx] == proc_q[wait_ctx_i]) && (cb_q[ctx] == cb_q[wait_ctx_i])) begin
        wait_o = 1'b1;
      end
    end
  end

  // a prefetch ahead of dispatch waits for every job in flight that writes its code block
  always_comb begin
    ahead_wait_o = 1'b0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (writer[ctx] && (jid_q[ctx].queue == ahead_queue_i) && (proc_q[ctx] == ahead_proc_i)
          && (cb_q[ctx] == ahead_cb_i)) begin
        ahead_wait_o = 1'b1;
      end
    end
  end

  // lowest free context and oldest finished job
  always_comb begin
    free_valid_o = 1'b0;
    free_ctx_o = '0;
    finish_valid_o = 1'b0;
    finish_ctx_o = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (!valid_q[ctx]) begin
        free_valid_o = 1'b1;
        free_ctx_o   = CTX_W'(ctx);
      end
      if (ready[ctx] && ((older_q[ctx] & ready) == '0)) begin
        finish_valid_o = 1'b1;
        finish_ctx_o   = CTX_W'(ctx);
      end
    end
  end

  always_comb begin
    queue_busy_o = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (valid_q[ctx]) begin
        queue_busy_o[jid_q[ctx].queue] = 1'b1;
      end
    end
  end

  `GDR_ASSERT(no_double_page_write, wb_page_valid_i |-> valid_q[wb_page_ctx_i])
  `GDR_ASSERT(wb_last_valid_ctx, wb_last_valid_i |-> valid_q[wb_last_ctx_i])
  `GDR_ASSERT(older_only_valid, (older_q[wait_ctx_i] & ~valid_q) == '0)

endmodule
