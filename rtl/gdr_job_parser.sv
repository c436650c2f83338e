`include "gdr_assert.svh"

module gdr_job_parser
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter bit INLINE = 1'b0
) (
    input  logic                            clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  gdr_queue_cfg_t                  queue_cfg_i   [NUM_QUEUES],
    input  logic           [NUM_QUEUES-1:0] flush_active_i,
    input  logic                            desc_valid_i,
    output logic                            desc_ready_o,
    input  gdr_jid_t                        desc_jid_i,
    input  gdr_desc_t                       desc_i,
    input  logic                            desc_error_i,
    output logic                            job_valid_o,
    input  logic                            job_ready_i,
    output gdr_job_t                        job_o
);

  logic                 advance;
  logic                 front_valid;
  gdr_job_t             front_job;
  logic     [NCB_W-1:0] highest;

  assign desc_ready_o = advance;

  // checks, segmentation, k0 and the highest position
  gdr_job_parser_front #(
      .LANES (LANES),
      .INLINE(INLINE)
  ) u_front (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .queue_cfg_i   (queue_cfg_i),
      .flush_active_i(flush_active_i),
      .advance_i     (advance),
      .desc_valid_i  (desc_valid_i),
      .desc_jid_i    (desc_jid_i),
      .desc_i        (desc_i),
      .desc_error_i  (desc_error_i),
      .valid_o       (front_valid),
      .job_o         (front_job),
      .highest_o     (highest)
  );

  // column count and estimates
  gdr_job_parser_back u_back (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .advance_o  (advance),
      .valid_i    (front_valid),
      .job_i      (front_job),
      .highest_i  (highest),
      .job_valid_o(job_valid_o),
      .job_ready_i(job_ready_i),
      .job_o      (job_o)
  );

  `GDR_ASSERT_KNOWN(desc_ready_known, desc_ready_o)
  `GDR_COVER(stalled_desc, desc_valid_i && !desc_ready_o)

endmodule
