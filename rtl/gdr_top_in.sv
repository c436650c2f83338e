`include "gdr_assert.svh"

module gdr_top_in
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter int unsigned HARQ_BYTES = 2 * 1024 * 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // control, APB slave
    input logic [REG_ADDR_W-1:0] apb_paddr_i,
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [REG_DATA_W-1:0] apb_pwdata_i,
    input logic [3:0] apb_pstrb_i,
    output logic apb_pready_o,
    output logic [REG_DATA_W-1:0] apb_prdata_o,
    output logic apb_pslverr_o,

    // llrs from the demapper
    input logic [DATA_W-1:0] s_axis_llr_tdata_i,
    input logic [STRB_W-1:0] s_axis_llr_tkeep_i,
    input logic [IN_TUSER_W-1:0] s_axis_llr_tuser_i,
    input logic s_axis_llr_tlast_i,
    input logic s_axis_llr_tvalid_i,
    output logic s_axis_llr_tready_o,

    // decoded transport blocks
    output logic [DATA_W-1:0] m_axis_out_tdata_o,
    output logic [STRB_W-1:0] m_axis_out_tkeep_o,
    output logic [OUT_TUSER_W-1:0] m_axis_out_tuser_o,
    output logic m_axis_out_tlast_o,
    output logic m_axis_out_tvalid_o,
    input logic m_axis_out_tready_i,

    output logic [NUM_QUEUES-1:0] irq_o
);

  localparam int unsigned HARQ_PAGE_COUNT = HARQ_BYTES / (HARQ_PAGE_WORDS * DATA_W / 8);

  logic rst_n;

  logic reg_req_valid;
  logic reg_req_ready;
  logic reg_req_write;
  logic [REG_ADDR_W-1:0] reg_req_addr;
  logic [REG_DATA_W-1:0] reg_req_wdata;
  logic [3:0] reg_req_wstrb;
  logic reg_rsp_valid;
  logic reg_rsp_ready;
  logic [REG_DATA_W-1:0] reg_rsp_rdata;
  logic reg_rsp_error;

  // the host-memory clients of the core stay idle in this build
  /* verilator lint_off UNUSEDSIGNAL */
  logic desc_rd_req_valid;
  gdr_bus_req_t desc_rd_req;
  logic desc_rd_data_ready;
  logic cpl_wr_req_valid;
  gdr_bus_req_t cpl_wr_req;
  logic cpl_wr_data_valid;
  gdr_wr_data_t cpl_wr_data;
  logic llr_fetch_req_valid;
  gdr_bus_req_t llr_fetch_req;
  /* verilator lint_on UNUSEDSIGNAL */

  logic pool_wr_valid;
  logic pool_wr_ready;
  gdr_jid_t pool_wr_jid;
  logic [GEN_W-1:0] pool_wr_gen;
  logic [BEAT_W-1:0] pool_wr_data;
  logic [5:0] pool_wr_count;
  logic pool_wr_last;
  logic pool_wr_error;

  logic [QUEUE_W-1:0] slot_lookup_queue;
  logic [SLOT_W-1:0] slot_lookup_slot;
  logic slot_lookup_posted;
  logic [GEN_W-1:0] slot_lookup_gen;
  logic ingress_drop;

  logic out_valid;
  logic out_ready;
  gdr_out_beat_t out_beat;
  logic out_done_valid;
  logic out_done_error;

  logic hm_rd_req_valid;
  logic hm_rd_req_ready;
  gdr_hm_req_t hm_rd_req;
  logic hm_rd_data_valid;
  logic hm_rd_data_ready;
  gdr_hm_rdata_t hm_rd_data;
  logic hm_wr_valid;
  logic hm_wr_ready;
  gdr_hm_wdata_t hm_wr;
  logic hm_wr_ack_valid;
  logic hm_wr_ack_error;
  // the card-memory base address has no use with on-chip storage
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDR_W-1:0] harq_base;
  /* verilator lint_on UNUSEDSIGNAL */

  // reset release
  gdr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // register access
  gdr_apb_slave u_apb_slave (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .apb_paddr_i  (apb_paddr_i),
      .apb_psel_i   (apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i (apb_pwrite_i),
      .apb_pwdata_i (apb_pwdata_i),
      .apb_pstrb_i  (apb_pstrb_i),
      .apb_pready_o (apb_pready_o),
      .apb_prdata_o (apb_prdata_o),
      .apb_pslverr_o(apb_pslverr_o),
      .req_valid_o  (reg_req_valid),
      .req_ready_i  (reg_req_ready),
      .req_write_o  (reg_req_write),
      .req_addr_o   (reg_req_addr),
      .req_wdata_o  (reg_req_wdata),
      .req_wstrb_o  (reg_req_wstrb),
      .rsp_valid_i  (reg_rsp_valid),
      .rsp_ready_o  (reg_rsp_ready),
      .rsp_rdata_i  (reg_rsp_rdata),
      .rsp_error_i  (reg_rsp_error)
  );

  // shared datapath; the host-memory clients stay idle in this build
  gdr_core #(
      .LANES          (LANES),
      .INLINE         (1'b1),
      .HARQ_PAGE_COUNT(HARQ_PAGE_COUNT)
  ) u_core (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .reg_req_valid_i      (reg_req_valid),
      .reg_req_ready_o      (reg_req_ready),
      .reg_req_write_i      (reg_req_write),
      .reg_req_addr_i       (reg_req_addr),
      .reg_req_wdata_i      (reg_req_wdata),
      .reg_req_wstrb_i      (reg_req_wstrb),
      .reg_rsp_valid_o      (reg_rsp_valid),
      .reg_rsp_ready_i      (reg_rsp_ready),
      .reg_rsp_rdata_o      (reg_rsp_rdata),
      .reg_rsp_error_o      (reg_rsp_error),
      .desc_rd_req_valid_o  (desc_rd_req_valid),
      .desc_rd_req_ready_i  (1'b0),
      .desc_rd_req_o        (desc_rd_req),
      .desc_rd_data_valid_i (1'b0),
      .desc_rd_data_ready_o (desc_rd_data_ready),
      .desc_rd_data_i       ('0),
      .cpl_wr_req_valid_o   (cpl_wr_req_valid),
      .cpl_wr_req_ready_i   (1'b0),
      .cpl_wr_req_o         (cpl_wr_req),
      .cpl_wr_data_valid_o  (cpl_wr_data_valid),
      .cpl_wr_data_ready_i  (1'b0),
      .cpl_wr_data_o        (cpl_wr_data),
      .cpl_wr_rsp_valid_i   (1'b0),
      .cpl_wr_rsp_i         ('0),
      .llr_fetch_req_valid_o(llr_fetch_req_valid),
      .llr_fetch_req_ready_i(1'b0),
      .llr_fetch_req_o      (llr_fetch_req),
      .pool_wr_valid_i      (pool_wr_valid),
      .pool_wr_ready_o      (pool_wr_ready),
      .pool_wr_jid_i        (pool_wr_jid),
      .pool_wr_gen_i        (pool_wr_gen),
      .pool_wr_data_i       (pool_wr_data),
      .pool_wr_count_i      (pool_wr_count),
      .pool_wr_last_i       (pool_wr_last),
      .pool_wr_error_i      (pool_wr_error),
      .slot_lookup_queue_i  (slot_lookup_queue),
      .slot_lookup_slot_i   (slot_lookup_slot),
      .slot_lookup_posted_o (slot_lookup_posted),
      .slot_lookup_gen_o    (slot_lookup_gen),
      .ingress_drop_i       (ingress_drop),
      .out_valid_o          (out_valid),
      .out_ready_i          (out_ready),
      .out_o                (out_beat),
      .out_done_valid_i     (out_done_valid),
      .out_done_error_i     (out_done_error),
      .hm_rd_req_valid_o    (hm_rd_req_valid),
      .hm_rd_req_ready_i    (hm_rd_req_ready),
      .hm_rd_req_o          (hm_rd_req),
      .hm_rd_data_valid_i   (hm_rd_data_valid),
      .hm_rd_data_ready_o   (hm_rd_data_ready),
      .hm_rd_data_i         (hm_rd_data),
      .hm_wr_valid_o        (hm_wr_valid),
      .hm_wr_ready_i        (hm_wr_ready),
      .hm_wr_o              (hm_wr),
      .hm_wr_ack_valid_i    (hm_wr_ack_valid),
      .hm_wr_ack_error_i    (hm_wr_ack_error),
      .harq_base_o          (harq_base),
      .irq_o                (irq_o)
  );

  // llr stream into the pool
  gdr_stream_ingress u_stream_ingress (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .s_axis_tdata_i      (s_axis_llr_tdata_i),
      .s_axis_tkeep_i      (s_axis_llr_tkeep_i),
      .s_axis_tuser_i      (s_axis_llr_tuser_i),
      .s_axis_tlast_i      (s_axis_llr_tlast_i),
      .s_axis_tvalid_i     (s_axis_llr_tvalid_i),
      .s_axis_tready_o     (s_axis_llr_tready_o),
      .slot_lookup_queue_o (slot_lookup_queue),
      .slot_lookup_slot_o  (slot_lookup_slot),
      .slot_lookup_posted_i(slot_lookup_posted),
      .slot_lookup_gen_i   (slot_lookup_gen),
      .pool_wr_valid_o     (pool_wr_valid),
      .pool_wr_ready_i     (pool_wr_ready),
      .pool_wr_jid_o       (pool_wr_jid),
      .pool_wr_gen_o       (pool_wr_gen),
      .pool_wr_data_o      (pool_wr_data),
      .pool_wr_count_o     (pool_wr_count),
      .pool_wr_last_o      (pool_wr_last),
      .pool_wr_error_o     (pool_wr_error),
      .drop_o              (ingress_drop)
  );

  // decoded output stream
  gdr_stream_egress u_stream_egress (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .out_valid_i     (out_valid),
      .out_ready_o     (out_ready),
      .out_i           (out_beat),
      .out_done_valid_o(out_done_valid),
      .out_done_error_o(out_done_error),
      .m_axis_tdata_o  (m_axis_out_tdata_o),
      .m_axis_tkeep_o  (m_axis_out_tkeep_o),
      .m_axis_tuser_o  (m_axis_out_tuser_o),
      .m_axis_tlast_o  (m_axis_out_tlast_o),
      .m_axis_tvalid_o (m_axis_out_tvalid_o),
      .m_axis_tready_i (m_axis_out_tready_i)
  );

  // on-chip harq storage
  gdr_harq_sram #(
      .PAGE_COUNT(HARQ_PAGE_COUNT)
  ) u_harq_sram (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rd_req_valid_i (hm_rd_req_valid),
      .rd_req_ready_o (hm_rd_req_ready),
      .rd_req_i       (hm_rd_req),
      .rd_data_valid_o(hm_rd_data_valid),
      .rd_data_ready_i(hm_rd_data_ready),
      .rd_data_o      (hm_rd_data),
      .wr_valid_i     (hm_wr_valid),
      .wr_ready_o     (hm_wr_ready),
      .wr_i           (hm_wr),
      .wr_ack_valid_o (hm_wr_ack_valid),
      .wr_ack_error_o (hm_wr_ack_error)
  );

  `GDR_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)
  `GDR_ASSERT_KNOWN(tready_known, s_axis_llr_tready_o, clk_i, rst_n)

endmodule
