`include "gdr_assert.svh"

module gdr_top_la
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input logic clk_i,
    input logic rst_ni,

    // control, AXI4-Lite slave
    input logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input logic [2:0] s_axil_awprot_i,
    input logic s_axil_awvalid_i,
    output logic s_axil_awready_o,
    input logic [REG_DATA_W-1:0] s_axil_wdata_i,
    input logic [3:0] s_axil_wstrb_i,
    input logic s_axil_wvalid_i,
    output logic s_axil_wready_o,
    output logic [1:0] s_axil_bresp_o,
    output logic s_axil_bvalid_o,
    input logic s_axil_bready_i,
    input logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    input logic [2:0] s_axil_arprot_i,
    input logic s_axil_arvalid_i,
    output logic s_axil_arready_o,
    output logic [REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [1:0] s_axil_rresp_o,
    output logic s_axil_rvalid_o,
    input logic s_axil_rready_i,

    // host memory master (descriptors, llrs, output, completions) and card dram master (harq)
    output logic [AXI_ID_W-1:0] m0_axi_awid_o,
    output logic [ADDR_W-1:0] m0_axi_awaddr_o,
    output logic [7:0] m0_axi_awlen_o,
    output logic [2:0] m0_axi_awsize_o,
    output logic [1:0] m0_axi_awburst_o,
    output logic m0_axi_awlock_o,
    output logic [3:0] m0_axi_awcache_o,
    output logic [2:0] m0_axi_awprot_o,
    output logic [3:0] m0_axi_awqos_o,
    output logic m0_axi_awvalid_o,
    input logic m0_axi_awready_i,
    output logic [DATA_W-1:0] m0_axi_wdata_o,
    output logic [STRB_W-1:0] m0_axi_wstrb_o,
    output logic m0_axi_wlast_o,
    output logic m0_axi_wvalid_o,
    input logic m0_axi_wready_i,
    input logic [AXI_ID_W-1:0] m0_axi_bid_i,
    input logic [1:0] m0_axi_bresp_i,
    input logic m0_axi_bvalid_i,
    output logic m0_axi_bready_o,
    output logic [AXI_ID_W-1:0] m0_axi_arid_o,
    output logic [ADDR_W-1:0] m0_axi_araddr_o,
    output logic [7:0] m0_axi_arlen_o,
    output logic [2:0] m0_axi_arsize_o,
    output logic [1:0] m0_axi_arburst_o,
    output logic m0_axi_arlock_o,
    output logic [3:0] m0_axi_arcache_o,
    output logic [2:0] m0_axi_arprot_o,
    output logic [3:0] m0_axi_arqos_o,
    output logic m0_axi_arvalid_o,
    input logic m0_axi_arready_i,
    input logic [AXI_ID_W-1:0] m0_axi_rid_i,
    input logic [DATA_W-1:0] m0_axi_rdata_i,
    input logic [1:0] m0_axi_rresp_i,
    input logic m0_axi_rlast_i,
    input logic m0_axi_rvalid_i,
    output logic m0_axi_rready_o,
    output logic [AXI_ID_W-1:0] m1_axi_awid_o,
    output logic [ADDR_W-1:0] m1_axi_awaddr_o,
    output logic [7:0] m1_axi_awlen_o,
    output logic [2:0] m1_axi_awsize_o,
    output logic [1:0] m1_axi_awburst_o,
    output logic m1_axi_awlock_o,
    output logic [3:0] m1_axi_awcache_o,
    output logic [2:0] m1_axi_awprot_o,
    output logic [3:0] m1_axi_awqos_o,
    output logic m1_axi_awvalid_o,
    input logic m1_axi_awready_i,
    output logic [DATA_W-1:0] m1_axi_wdata_o,
    output logic [STRB_W-1:0] m1_axi_wstrb_o,
    output logic m1_axi_wlast_o,
    output logic m1_axi_wvalid_o,
    input logic m1_axi_wready_i,
    input logic [AXI_ID_W-1:0] m1_axi_bid_i,
    input logic [1:0] m1_axi_bresp_i,
    input logic m1_axi_bvalid_i,
    output logic m1_axi_bready_o,
    output logic [AXI_ID_W-1:0] m1_axi_arid_o,
    output logic [ADDR_W-1:0] m1_axi_araddr_o,
    output logic [7:0] m1_axi_arlen_o,
    output logic [2:0] m1_axi_arsize_o,
    output logic [1:0] m1_axi_arburst_o,
    output logic m1_axi_arlock_o,
    output logic [3:0] m1_axi_arcache_o,
    output logic [2:0] m1_axi_arprot_o,
    output logic [3:0] m1_axi_arqos_o,
    output logic m1_axi_arvalid_o,
    input logic m1_axi_arready_i,
    input logic [AXI_ID_W-1:0] m1_axi_rid_i,
    input logic [DATA_W-1:0] m1_axi_rdata_i,
    input logic [1:0] m1_axi_rresp_i,
    input logic m1_axi_rlast_i,
    input logic m1_axi_rvalid_i,
    output logic m1_axi_rready_o,

    output logic [NUM_QUEUES-1:0] irq_o
);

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

  logic rd_req_valid[2];
  logic rd_req_ready[2];
  gdr_bus_req_t rd_req[2];
  logic rd_data_valid[2];
  logic rd_data_ready[2];
  gdr_rd_data_t rd_data[2];

  logic cpl_wr_req_valid;
  logic cpl_wr_req_ready;
  gdr_bus_req_t cpl_wr_req;
  logic cpl_wr_data_valid;
  logic cpl_wr_data_ready;
  gdr_wr_data_t cpl_wr_data;
  logic cpl_wr_rsp_valid;
  gdr_wr_rsp_t cpl_wr_rsp;

  logic llr_fetch_req_valid;
  logic llr_fetch_req_ready;
  gdr_bus_req_t llr_fetch_req;

  logic pool_wr_valid;
  logic pool_wr_ready;
  gdr_jid_t pool_wr_jid;
  logic [GEN_W-1:0] pool_wr_gen;
  logic [BEAT_W-1:0] pool_wr_data;
  logic [5:0] pool_wr_count;
  logic pool_wr_last;
  logic pool_wr_error;

  // the posted-slot lookup serves the input stream of the inline build only
  /* verilator lint_off UNUSEDSIGNAL */
  logic slot_lookup_posted;
  logic [GEN_W-1:0] slot_lookup_gen;
  /* verilator lint_on UNUSEDSIGNAL */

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
  logic [ADDR_W-1:0] harq_base;

  // reset release
  gdr_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // register access
  gdr_axil_slave u_axil_slave (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .req_valid_o     (reg_req_valid),
      .req_ready_i     (reg_req_ready),
      .req_write_o     (reg_req_write),
      .req_addr_o      (reg_req_addr),
      .req_wdata_o     (reg_req_wdata),
      .req_wstrb_o     (reg_req_wstrb),
      .rsp_valid_i     (reg_rsp_valid),
      .rsp_ready_o     (reg_rsp_ready),
      .rsp_rdata_i     (reg_rsp_rdata),
      .rsp_error_i     (reg_rsp_error)
  );

  // shared datapath
  gdr_core #(
      .LANES          (LANES),
      .INLINE         (1'b0),
      .HARQ_PAGE_COUNT(8192)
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
      .desc_rd_req_valid_o  (rd_req_valid[0]),
      .desc_rd_req_ready_i  (rd_req_ready[0]),
      .desc_rd_req_o        (rd_req[0]),
      .desc_rd_data_valid_i (rd_data_valid[0]),
      .desc_rd_data_ready_o (rd_data_ready[0]),
      .desc_rd_data_i       (rd_data[0]),
      .cpl_wr_req_valid_o   (cpl_wr_req_valid),
      .cpl_wr_req_ready_i   (cpl_wr_req_ready),
      .cpl_wr_req_o         (cpl_wr_req),
      .cpl_wr_data_valid_o  (cpl_wr_data_valid),
      .cpl_wr_data_ready_i  (cpl_wr_data_ready),
      .cpl_wr_data_o        (cpl_wr_data),
      .cpl_wr_rsp_valid_i   (cpl_wr_rsp_valid),
      .cpl_wr_rsp_i         (cpl_wr_rsp),
      .llr_fetch_req_valid_o(llr_fetch_req_valid),
      .llr_fetch_req_ready_i(llr_fetch_req_ready),
      .llr_fetch_req_o      (llr_fetch_req),
      .pool_wr_valid_i      (pool_wr_valid),
      .pool_wr_ready_o      (pool_wr_ready),
      .pool_wr_jid_i        (pool_wr_jid),
      .pool_wr_gen_i        (pool_wr_gen),
      .pool_wr_data_i       (pool_wr_data),
      .pool_wr_count_i      (pool_wr_count),
      .pool_wr_last_i       (pool_wr_last),
      .pool_wr_error_i      (pool_wr_error),
      .slot_lookup_queue_i  ('0),
      .slot_lookup_slot_i   ('0),
      .slot_lookup_posted_o (slot_lookup_posted),
      .slot_lookup_gen_o    (slot_lookup_gen),
      .ingress_drop_i       (1'b0),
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

  // llr prefetch into the pool
  gdr_llr_fetch u_llr_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .req_valid_i    (llr_fetch_req_valid),
      .req_ready_o    (llr_fetch_req_ready),
      .req_i          (llr_fetch_req),
      .rd_req_valid_o (rd_req_valid[1]),
      .rd_req_ready_i (rd_req_ready[1]),
      .rd_req_o       (rd_req[1]),
      .rd_data_valid_i(rd_data_valid[1]),
      .rd_data_ready_o(rd_data_ready[1]),
      .rd_data_i      (rd_data[1]),
      .pool_wr_valid_o(pool_wr_valid),
      .pool_wr_ready_i(pool_wr_ready),
      .pool_wr_jid_o  (pool_wr_jid),
      .pool_wr_gen_o  (pool_wr_gen),
      .pool_wr_data_o (pool_wr_data),
      .pool_wr_count_o(pool_wr_count),
      .pool_wr_last_o (pool_wr_last),
      .pool_wr_error_o(pool_wr_error)
  );

  // host memory reads
  gdr_axi_rd #(
      .CLIENTS(2)
  ) u_axi_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .req_valid_i  (rd_req_valid),
      .req_ready_o  (rd_req_ready),
      .req_i        (rd_req),
      .data_valid_o (rd_data_valid),
      .data_ready_i (rd_data_ready),
      .data_o       (rd_data),
      .axi_arid_o   (m0_axi_arid_o),
      .axi_araddr_o (m0_axi_araddr_o),
      .axi_arlen_o  (m0_axi_arlen_o),
      .axi_arsize_o (m0_axi_arsize_o),
      .axi_arburst_o(m0_axi_arburst_o),
      .axi_arlock_o (m0_axi_arlock_o),
      .axi_arcache_o(m0_axi_arcache_o),
      .axi_arprot_o (m0_axi_arprot_o),
      .axi_arqos_o  (m0_axi_arqos_o),
      .axi_arvalid_o(m0_axi_arvalid_o),
      .axi_arready_i(m0_axi_arready_i),
      .axi_rid_i    (m0_axi_rid_i),
      .axi_rdata_i  (m0_axi_rdata_i),
      .axi_rresp_i  (m0_axi_rresp_i),
      .axi_rlast_i  (m0_axi_rlast_i),
      .axi_rvalid_i (m0_axi_rvalid_i),
      .axi_rready_o (m0_axi_rready_o)
  );

  // host memory writes
  gdr_axi_wr u_axi_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .out_valid_i     (out_valid),
      .out_ready_o     (out_ready),
      .out_i           (out_beat),
      .out_done_valid_o(out_done_valid),
      .out_done_error_o(out_done_error),
      .cpl_req_valid_i (cpl_wr_req_valid),
      .cpl_req_ready_o (cpl_wr_req_ready),
      .cpl_req_i       (cpl_wr_req),
      .cpl_data_valid_i(cpl_wr_data_valid),
      .cpl_data_ready_o(cpl_wr_data_ready),
      .cpl_data_i      (cpl_wr_data),
      .cpl_rsp_valid_o (cpl_wr_rsp_valid),
      .cpl_rsp_o       (cpl_wr_rsp),
      .axi_awid_o      (m0_axi_awid_o),
      .axi_awaddr_o    (m0_axi_awaddr_o),
      .axi_awlen_o     (m0_axi_awlen_o),
      .axi_awsize_o    (m0_axi_awsize_o),
      .axi_awburst_o   (m0_axi_awburst_o),
      .axi_awlock_o    (m0_axi_awlock_o),
      .axi_awcache_o   (m0_axi_awcache_o),
      .axi_awprot_o    (m0_axi_awprot_o),
      .axi_awqos_o     (m0_axi_awqos_o),
      .axi_awvalid_o   (m0_axi_awvalid_o),
      .axi_awready_i   (m0_axi_awready_i),
      .axi_wdata_o     (m0_axi_wdata_o),
      .axi_wstrb_o     (m0_axi_wstrb_o),
      .axi_wlast_o     (m0_axi_wlast_o),
      .axi_wvalid_o    (m0_axi_wvalid_o),
      .axi_wready_i    (m0_axi_wready_i),
      .axi_bid_i       (m0_axi_bid_i),
      .axi_bresp_i     (m0_axi_bresp_i),
      .axi_bvalid_i    (m0_axi_bvalid_i),
      .axi_bready_o    (m0_axi_bready_o)
  );

  // harq soft bits in card dram
  gdr_harq_axi u_harq_axi (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .harq_base_i    (harq_base),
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
      .wr_ack_error_o (hm_wr_ack_error),
      .axi_awid_o     (m1_axi_awid_o),
      .axi_awaddr_o   (m1_axi_awaddr_o),
      .axi_awlen_o    (m1_axi_awlen_o),
      .axi_awsize_o   (m1_axi_awsize_o),
      .axi_awburst_o  (m1_axi_awburst_o),
      .axi_awlock_o   (m1_axi_awlock_o),
      .axi_awcache_o  (m1_axi_awcache_o),
      .axi_awprot_o   (m1_axi_awprot_o),
      .axi_awqos_o    (m1_axi_awqos_o),
      .axi_awvalid_o  (m1_axi_awvalid_o),
      .axi_awready_i  (m1_axi_awready_i),
      .axi_wdata_o    (m1_axi_wdata_o),
      .axi_wstrb_o    (m1_axi_wstrb_o),
      .axi_wlast_o    (m1_axi_wlast_o),
      .axi_wvalid_o   (m1_axi_wvalid_o),
      .axi_wready_i   (m1_axi_wready_i),
      .axi_bid_i      (m1_axi_bid_i),
      .axi_bresp_i    (m1_axi_bresp_i),
      .axi_bvalid_i   (m1_axi_bvalid_i),
      .axi_bready_o   (m1_axi_bready_o),
      .axi_arid_o     (m1_axi_arid_o),
      .axi_araddr_o   (m1_axi_araddr_o),
      .axi_arlen_o    (m1_axi_arlen_o),
      .axi_arsize_o   (m1_axi_arsize_o),
      .axi_arburst_o  (m1_axi_arburst_o),
      .axi_arlock_o   (m1_axi_arlock_o),
      .axi_arcache_o  (m1_axi_arcache_o),
      .axi_arprot_o   (m1_axi_arprot_o),
      .axi_arqos_o    (m1_axi_arqos_o),
      .axi_arvalid_o  (m1_axi_arvalid_o),
      .axi_arready_i  (m1_axi_arready_i),
      .axi_rid_i      (m1_axi_rid_i),
      .axi_rdata_i    (m1_axi_rdata_i),
      .axi_rresp_i    (m1_axi_rresp_i),
      .axi_rlast_i    (m1_axi_rlast_i),
      .axi_rvalid_i   (m1_axi_rvalid_i),
      .axi_rready_o   (m1_axi_rready_o)
  );

  `GDR_ASSERT_KNOWN(irq_known, irq_o, clk_i, rst_n)

endmodule
