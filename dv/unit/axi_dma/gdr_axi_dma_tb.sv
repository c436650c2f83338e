module gdr_axi_dma_tb
  import gdr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                   desc_req_valid_i,
    output logic                   desc_req_ready_o,
    input  logic [     ADDR_W-1:0] desc_req_addr_i,
    input  logic [BUS_BEATS_W-1:0] desc_req_beats_i,
    input  logic [      JID_W-1:0] desc_req_tag_i,
    output logic                   desc_data_valid_o,
    input  logic                   desc_data_ready_i,
    output logic [     DATA_W-1:0] desc_data_o,
    output logic                   desc_data_last_o,
    output logic                   desc_data_error_o,
    output logic [      JID_W-1:0] desc_data_tag_o,

    input  logic                   llr_req_valid_i,
    output logic                   llr_req_ready_o,
    input  logic [     ADDR_W-1:0] llr_req_addr_i,
    input  logic [BUS_BEATS_W-1:0] llr_req_beats_i,
    input  logic [        E_W-1:0] llr_req_llrs_i,
    input  logic [      JID_W-1:0] llr_req_tag_i,
    output logic                   pool_wr_valid_o,
    input  logic                   pool_wr_ready_i,
    output logic [      JID_W-1:0] pool_wr_jid_o,
    output logic [      GEN_W-1:0] pool_wr_gen_o,
    output logic [     BEAT_W-1:0] pool_wr_data_o,
    output logic [            5:0] pool_wr_count_o,
    output logic                   pool_wr_last_o,
    output logic                   pool_wr_error_o,

    input  logic              out_valid_i,
    output logic              out_ready_o,
    input  logic [DATA_W-1:0] out_data_i,
    input  logic [STRB_W-1:0] out_keep_i,
    input  logic [ADDR_W-1:0] out_addr_i,
    input  logic              out_chunk_last_i,
    output logic              out_done_valid_o,
    output logic              out_done_error_o,

    input  logic                   cpl_req_valid_i,
    output logic                   cpl_req_ready_o,
    input  logic [     ADDR_W-1:0] cpl_req_addr_i,
    input  logic [BUS_BEATS_W-1:0] cpl_req_beats_i,
    input  logic [      JID_W-1:0] cpl_req_tag_i,
    input  logic                   cpl_data_valid_i,
    output logic                   cpl_data_ready_o,
    input  logic [     DATA_W-1:0] cpl_data_i,
    input  logic [     STRB_W-1:0] cpl_strb_i,
    input  logic                   cpl_last_i,
    output logic                   cpl_rsp_valid_o,
    output logic                   cpl_rsp_error_o,
    output logic [      JID_W-1:0] cpl_rsp_tag_o,

    output logic [AXI_ID_W-1:0] m_axi_awid_o,
    output logic [  ADDR_W-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_awlock_o,
    output logic [         3:0] m_axi_awcache_o,
    output logic [         2:0] m_axi_awprot_o,
    output logic [         3:0] m_axi_awqos_o,
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  DATA_W-1:0] m_axi_wdata_o,
    output logic [  STRB_W-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    output logic [AXI_ID_W-1:0] m_axi_arid_o,
    output logic [  ADDR_W-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    output logic                m_axi_arlock_o,
    output logic [         3:0] m_axi_arcache_o,
    output logic [         2:0] m_axi_arprot_o,
    output logic [         3:0] m_axi_arqos_o,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    input  logic [AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [  DATA_W-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o
);

  logic rd_req_valid[2];
  logic rd_req_ready[2];
  gdr_bus_req_t rd_req[2];
  logic rd_data_valid[2];
  logic rd_data_ready[2];
  gdr_rd_data_t rd_data[2];
  gdr_bus_req_t llr_req;
  gdr_jid_t pool_jid;
  gdr_out_beat_t out_beat;
  gdr_bus_req_t cpl_req;
  gdr_wr_data_t cpl_data;
  gdr_wr_rsp_t cpl_rsp;
  gdr_rd_data_t desc_data;

  assign rd_req_valid[0] = desc_req_valid_i;
  assign desc_req_ready_o = rd_req_ready[0];
  assign rd_req[0] = '{
          addr: desc_req_addr_i,
          beats: desc_req_beats_i,
          llrs: '0,
          tag: desc_req_tag_i
      };
  assign desc_data_valid_o = rd_data_valid[0];
  assign rd_data_ready[0] = desc_data_ready_i;
  assign desc_data = rd_data[0];
  assign desc_data_o = desc_data.data;
  assign desc_data_last_o = desc_data.last;
  assign desc_data_error_o = desc_data.error;
  assign desc_data_tag_o = desc_data.tag;

  assign llr_req = '{
          addr: llr_req_addr_i,
          beats: llr_req_beats_i,
          llrs: llr_req_llrs_i,
          tag: llr_req_tag_i
      };
  assign pool_wr_jid_o = pool_jid;

  always_comb begin
    out_beat = '0;
    out_beat.data = out_data_i;
    out_beat.keep = out_keep_i;
    out_beat.addr = out_addr_i;
    out_beat.chunk_last = out_chunk_last_i;
  end

  assign cpl_req = '{
          addr: cpl_req_addr_i,
          beats: cpl_req_beats_i,
          llrs: '0,
          tag: cpl_req_tag_i
      };
  assign cpl_data = '{data: cpl_data_i, strb: cpl_strb_i, last: cpl_last_i};
  assign cpl_rsp_error_o = cpl_rsp.error;
  assign cpl_rsp_tag_o = cpl_rsp.tag;

  gdr_llr_fetch u_llr_fetch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (llr_req_valid_i),
      .req_ready_o    (llr_req_ready_o),
      .req_i          (llr_req),
      .rd_req_valid_o (rd_req_valid[1]),
      .rd_req_ready_i (rd_req_ready[1]),
      .rd_req_o       (rd_req[1]),
      .rd_data_valid_i(rd_data_valid[1]),
      .rd_data_ready_o(rd_data_ready[1]),
      .rd_data_i      (rd_data[1]),
      .pool_wr_valid_o(pool_wr_valid_o),
      .pool_wr_ready_i(pool_wr_ready_i),
      .pool_wr_jid_o  (pool_jid),
      .pool_wr_gen_o  (pool_wr_gen_o),
      .pool_wr_data_o (pool_wr_data_o),
      .pool_wr_count_o(pool_wr_count_o),
      .pool_wr_last_o (pool_wr_last_o),
      .pool_wr_error_o(pool_wr_error_o)
  );

  gdr_axi_rd #(
      .CLIENTS(2)
  ) u_axi_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (rd_req_valid),
      .req_ready_o  (rd_req_ready),
      .req_i        (rd_req),
      .data_valid_o (rd_data_valid),
      .data_ready_i (rd_data_ready),
      .data_o       (rd_data),
      .axi_arid_o   (m_axi_arid_o),
      .axi_araddr_o (m_axi_araddr_o),
      .axi_arlen_o  (m_axi_arlen_o),
      .axi_arsize_o (m_axi_arsize_o),
      .axi_arburst_o(m_axi_arburst_o),
      .axi_arlock_o (m_axi_arlock_o),
      .axi_arcache_o(m_axi_arcache_o),
      .axi_arprot_o (m_axi_arprot_o),
      .axi_arqos_o  (m_axi_arqos_o),
      .axi_arvalid_o(m_axi_arvalid_o),
      .axi_arready_i(m_axi_arready_i),
      .axi_rid_i    (m_axi_rid_i),
      .axi_rdata_i  (m_axi_rdata_i),
      .axi_rresp_i  (m_axi_rresp_i),
      .axi_rlast_i  (m_axi_rlast_i),
      .axi_rvalid_i (m_axi_rvalid_i),
      .axi_rready_o (m_axi_rready_o)
  );

  gdr_axi_wr u_axi_wr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .out_valid_i     (out_valid_i),
      .out_ready_o     (out_ready_o),
      .out_i           (out_beat),
      .out_done_valid_o(out_done_valid_o),
      .out_done_error_o(out_done_error_o),
      .cpl_req_valid_i (cpl_req_valid_i),
      .cpl_req_ready_o (cpl_req_ready_o),
      .cpl_req_i       (cpl_req),
      .cpl_data_valid_i(cpl_data_valid_i),
      .cpl_data_ready_o(cpl_data_ready_o),
      .cpl_data_i      (cpl_data),
      .cpl_rsp_valid_o (cpl_rsp_valid_o),
      .cpl_rsp_o       (cpl_rsp),
      .axi_awid_o      (m_axi_awid_o),
      .axi_awaddr_o    (m_axi_awaddr_o),
      .axi_awlen_o     (m_axi_awlen_o),
      .axi_awsize_o    (m_axi_awsize_o),
      .axi_awburst_o   (m_axi_awburst_o),
      .axi_awlock_o    (m_axi_awlock_o),
      .axi_awcache_o   (m_axi_awcache_o),
      .axi_awprot_o    (m_axi_awprot_o),
      .axi_awqos_o     (m_axi_awqos_o),
      .axi_awvalid_o   (m_axi_awvalid_o),
      .axi_awready_i   (m_axi_awready_i),
      .axi_wdata_o     (m_axi_wdata_o),
      .axi_wstrb_o     (m_axi_wstrb_o),
      .axi_wlast_o     (m_axi_wlast_o),
      .axi_wvalid_o    (m_axi_wvalid_o),
      .axi_wready_i    (m_axi_wready_i),
      .axi_bid_i       (m_axi_bid_i),
      .axi_bresp_i     (m_axi_bresp_i),
      .axi_bvalid_i    (m_axi_bvalid_i),
      .axi_bready_o    (m_axi_bready_o)
  );

endmodule
