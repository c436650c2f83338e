// synthesis only: the card-memory back end behind a bank of base registers and a
// read mux, so the path from a base register in another unit is timed
module gdr_harq_axi_base_synth
  import gdr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              base_write_i,
    input logic [       1:0] base_index_i,
    input logic [ADDR_W-1:0] base_data_i,
    input logic [       1:0] base_select_i,

    input  logic                         rd_req_valid_i,
    output logic                         rd_req_ready_o,
    input  gdr_hm_req_t                  rd_req_i,
    output logic                         rd_data_valid_o,
    input  logic                         rd_data_ready_i,
    output gdr_hm_rdata_t                rd_data_o,
    input  logic                         wr_valid_i,
    output logic                         wr_ready_o,
    input  gdr_hm_wdata_t                wr_i,
    output logic                         wr_ack_valid_o,
    output logic                         wr_ack_error_o,
    output logic          [AXI_ID_W-1:0] axi_awid_o,
    output logic          [  ADDR_W-1:0] axi_awaddr_o,
    output logic          [         7:0] axi_awlen_o,
    output logic          [         2:0] axi_awsize_o,
    output logic          [         1:0] axi_awburst_o,
    output logic                         axi_awlock_o,
    output logic          [         3:0] axi_awcache_o,
    output logic          [         2:0] axi_awprot_o,
    output logic          [         3:0] axi_awqos_o,
    output logic                         axi_awvalid_o,
    input  logic                         axi_awready_i,
    output logic          [  DATA_W-1:0] axi_wdata_o,
    output logic          [  STRB_W-1:0] axi_wstrb_o,
    output logic                         axi_wlast_o,
    output logic                         axi_wvalid_o,
    input  logic                         axi_wready_i,
    input  logic          [AXI_ID_W-1:0] axi_bid_i,
    input  logic          [         1:0] axi_bresp_i,
    input  logic                         axi_bvalid_i,
    output logic                         axi_bready_o,
    output logic          [AXI_ID_W-1:0] axi_arid_o,
    output logic          [  ADDR_W-1:0] axi_araddr_o,
    output logic          [         7:0] axi_arlen_o,
    output logic          [         2:0] axi_arsize_o,
    output logic          [         1:0] axi_arburst_o,
    output logic                         axi_arlock_o,
    output logic          [         3:0] axi_arcache_o,
    output logic          [         2:0] axi_arprot_o,
    output logic          [         3:0] axi_arqos_o,
    output logic                         axi_arvalid_o,
    input  logic                         axi_arready_i,
    input  logic          [AXI_ID_W-1:0] axi_rid_i,
    input  logic          [  DATA_W-1:0] axi_rdata_i,
    input  logic          [         1:0] axi_rresp_i,
    input  logic                         axi_rlast_i,
    input  logic                         axi_rvalid_i,
    output logic                         axi_rready_o
);

  localparam int unsigned BASES = 4;

  logic [ADDR_W-1:0] base_q[BASES];
  logic [1:0] select_q;
  logic [ADDR_W-1:0] harq_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < BASES; index++) begin
        base_q[index] <= '0;
      end
      select_q <= '0;
    end else begin
      if (base_write_i) begin
        base_q[base_index_i] <= base_data_i & ~ADDR_W'(STRB_W - 1);
      end
      select_q <= base_select_i;
    end
  end

  assign harq_base = base_q[select_q];

  gdr_harq_axi u_harq_axi (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .harq_base_i(harq_base),
      .rd_req_valid_i(rd_req_valid_i),
      .rd_req_ready_o(rd_req_ready_o),
      .rd_req_i(rd_req_i),
      .rd_data_valid_o(rd_data_valid_o),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o(rd_data_o),
      .wr_valid_i(wr_valid_i),
      .wr_ready_o(wr_ready_o),
      .wr_i(wr_i),
      .wr_ack_valid_o(wr_ack_valid_o),
      .wr_ack_error_o(wr_ack_error_o),
      .axi_awid_o(axi_awid_o),
      .axi_awaddr_o(axi_awaddr_o),
      .axi_awlen_o(axi_awlen_o),
      .axi_awsize_o(axi_awsize_o),
      .axi_awburst_o(axi_awburst_o),
      .axi_awlock_o(axi_awlock_o),
      .axi_awcache_o(axi_awcache_o),
      .axi_awprot_o(axi_awprot_o),
      .axi_awqos_o(axi_awqos_o),
      .axi_awvalid_o(axi_awvalid_o),
      .axi_awready_i(axi_awready_i),
      .axi_wdata_o(axi_wdata_o),
      .axi_wstrb_o(axi_wstrb_o),
      .axi_wlast_o(axi_wlast_o),
      .axi_wvalid_o(axi_wvalid_o),
      .axi_wready_i(axi_wready_i),
      .axi_bid_i(axi_bid_i),
      .axi_bresp_i(axi_bresp_i),
      .axi_bvalid_i(axi_bvalid_i),
      .axi_bready_o(axi_bready_o),
      .axi_arid_o(axi_arid_o),
      .axi_araddr_o(axi_araddr_o),
      .axi_arlen_o(axi_arlen_o),
      .axi_arsize_o(axi_arsize_o),
      .axi_arburst_o(axi_arburst_o),
      .axi_arlock_o(axi_arlock_o),
      .axi_arcache_o(axi_arcache_o),
      .axi_arprot_o(axi_arprot_o),
      .axi_arqos_o(axi_arqos_o),
      .axi_arvalid_o(axi_arvalid_o),
      .axi_arready_i(axi_arready_i),
      .axi_rid_i(axi_rid_i),
      .axi_rdata_i(axi_rdata_i),
      .axi_rresp_i(axi_rresp_i),
      .axi_rlast_i(axi_rlast_i),
      .axi_rvalid_i(axi_rvalid_i),
      .axi_rready_o(axi_rready_o)
  );

endmodule
