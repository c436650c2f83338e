`include "gdr_assert.svh"

module gdr_axil_slave
  import gdr_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // AXI4-Lite slave
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [           2:0] s_axil_awprot_i,
    input  logic                  s_axil_awvalid_i,
    output logic                  s_axil_awready_o,
    input  logic [REG_DATA_W-1:0] s_axil_wdata_i,
    input  logic [           3:0] s_axil_wstrb_i,
    input  logic                  s_axil_wvalid_i,
    output logic                  s_axil_wready_o,
    output logic [           1:0] s_axil_bresp_o,
    output logic                  s_axil_bvalid_o,
    input  logic                  s_axil_bready_i,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [           2:0] s_axil_arprot_i,
    input  logic                  s_axil_arvalid_i,
    output logic                  s_axil_arready_o,
    output logic [REG_DATA_W-1:0] s_axil_rdata_o,
    output logic [           1:0] s_axil_rresp_o,
    output logic                  s_axil_rvalid_o,
    input  logic                  s_axil_rready_i,

    // register bus
    output logic                  req_valid_o,
    input  logic                  req_ready_i,
    output logic                  req_write_o,
    output logic [REG_ADDR_W-1:0] req_addr_o,
    output logic [REG_DATA_W-1:0] req_wdata_o,
    output logic [           3:0] req_wstrb_o,
    input  logic                  rsp_valid_i,
    output logic                  rsp_ready_o,
    input  logic [REG_DATA_W-1:0] rsp_rdata_i,
    input  logic                  rsp_error_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // captured channels
  logic                  aw_valid_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic                  w_valid_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic [           3:0] w_strb_q;
  logic                  ar_valid_q;
  logic [REG_ADDR_W-1:0] ar_addr_q;

  // register bus transaction
  logic                  busy_q;
  logic                  req_sent_q;
  logic                  cur_write_q;
  logic                  prefer_read_q;
  logic                  write_ready;
  logic                  start_write;
  logic                  start_read;

  logic                  b_valid_q;
  logic [           1:0] b_resp_q;
  logic                  r_valid_q;
  logic [REG_DATA_W-1:0] r_data_q;
  logic [           1:0] r_resp_q;

  // a channel register is free while no beat is held; nothing is accepted in reset
  assign s_axil_awready_o = rst_ni && !aw_valid_q;
  assign s_axil_wready_o = rst_ni && !w_valid_q;
  assign s_axil_arready_o = rst_ni && !ar_valid_q;

  // reads and writes alternate when both wait
  assign write_ready = aw_valid_q && w_valid_q && !b_valid_q;
  assign start_write = !busy_q && write_ready && (!prefer_read_q || !ar_valid_q || r_valid_q);
  assign start_read = !busy_q && ar_valid_q && !r_valid_q && !start_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= '0;
      w_valid_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      busy_q <= 1'b0;
      req_sent_q <= 1'b0;
      cur_write_q <= 1'b0;
      prefer_read_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q <= RESP_OKAY;
      r_valid_q <= 1'b0;
      r_data_q <= '0;
      r_resp_q <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= s_axil_awaddr_i;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_valid_q <= 1'b1;
        w_data_q  <= s_axil_wdata_i;
        w_strb_q  <= s_axil_wstrb_i;
      end
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= s_axil_araddr_i;
      end

      if (start_write || start_read) begin
        busy_q <= 1'b1;
        req_sent_q <= 1'b0;
        cur_write_q <= start_write;
        prefer_read_q <= start_write;
      end else if (busy_q && req_valid_o && req_ready_i) begin
        req_sent_q <= 1'b1;
      end

      if (busy_q && req_sent_q && rsp_valid_i) begin
        busy_q <= 1'b0;
        if (cur_write_q) begin
          aw_valid_q <= 1'b0;
          w_valid_q  <= 1'b0;
          b_valid_q  <= 1'b1;
          b_resp_q   <= rsp_error_i ? RESP_SLVERR : RESP_OKAY;
        end else begin
          ar_valid_q <= 1'b0;
          r_valid_q  <= 1'b1;
          r_data_q   <= rsp_rdata_i;
          r_resp_q   <= rsp_error_i ? RESP_SLVERR : RESP_OKAY;
        end
      end

      if (s_axil_bvalid_o && s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
      if (s_axil_rvalid_o && s_axil_rready_i) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign req_valid_o = busy_q && !req_sent_q;
  assign req_write_o = cur_write_q;
  assign req_addr_o = cur_write_q ? aw_addr_q : ar_addr_q;
  assign req_wdata_o = w_data_q;
  assign req_wstrb_o = cur_write_q ? w_strb_q : 4'b0000;
  assign rsp_ready_o = busy_q && req_sent_q;

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = b_resp_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;

  // protection attributes carry no meaning for this block
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot_i, s_axil_arprot_i};

  `GDR_ASSERT_HOLD(req_hold, req_valid_o, req_ready_i, {req_write_o, req_addr_o, req_wdata_o,
                                                        req_wstrb_o})
  `GDR_ASSERT_HOLD(b_hold, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `GDR_ASSERT_HOLD(r_hold, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o})
  `GDR_ASSERT(rsp_only_when_sent, rsp_valid_i |-> (busy_q && req_sent_q))
  `GDR_ASSERT_KNOWN(awready_known, s_axil_awready_o)
  `GDR_ASSERT_KNOWN(bvalid_known, s_axil_bvalid_o)
  `GDR_ASSERT_KNOWN(rvalid_known, s_axil_rvalid_o)

endmodule
