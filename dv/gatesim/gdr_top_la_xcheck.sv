`timescale 1ns / 1ps

// Reset of the look-aside netlist in Icarus. Every register and RAM word of
// the netlist starts at X, so an output that reset does not reach stays X.

module gdr_top_la_xcheck;

  parameter int LANES = 2;

  localparam int REG_ADDR_W = 18;
  localparam int REG_DATA_W = 32;
  localparam int ADDR_W = 64;
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int ID_W = 4;
  localparam int QUEUES = 16;
  localparam int ADDR_CHANNEL_W = ID_W + ADDR_W + 8 + 3 + 2 + 1 + 4 + 3 + 4;
  localparam int PAYLOAD_W = REG_DATA_W + 2 * (2 * ADDR_CHANNEL_W + DATA_W + STRB_W + 1);

  localparam int RESET_CYCLES = 8;
  localparam int QUIET_EDGES = 2;
  localparam int IDLE_CYCLES = 256;
  localparam int READ_TIMEOUT = 64;

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4744_5210;
  localparam logic [REG_DATA_W-1:0] CAPS_VALUE = (QUEUES << 24) | LANES;

  logic clk_i;
  logic rst_ni;

  logic [REG_ADDR_W-1:0] s_axil_awaddr_i;
  logic s_axil_awvalid_i;
  logic [REG_DATA_W-1:0] s_axil_wdata_i;
  logic [3:0] s_axil_wstrb_i;
  logic s_axil_wvalid_i;
  logic s_axil_bready_i;
  logic [REG_ADDR_W-1:0] s_axil_araddr_i;
  logic s_axil_arvalid_i;
  logic s_axil_rready_i;
  wire s_axil_awready_o;
  wire s_axil_wready_o;
  wire [1:0] s_axil_bresp_o;
  wire s_axil_bvalid_o;
  wire s_axil_arready_o;
  wire [REG_DATA_W-1:0] s_axil_rdata_o;
  wire [1:0] s_axil_rresp_o;
  wire s_axil_rvalid_o;

  // masters: slave readies high, no response pending
  logic bus_ready;
  logic [ID_W-1:0] bus_id;
  logic [1:0] bus_resp;
  logic bus_valid;
  logic bus_last;
  logic [DATA_W-1:0] bus_data;

  wire [ID_W-1:0] m0_axi_awid_o;
  wire [ADDR_W-1:0] m0_axi_awaddr_o;
  wire [7:0] m0_axi_awlen_o;
  wire [2:0] m0_axi_awsize_o;
  wire [1:0] m0_axi_awburst_o;
  wire m0_axi_awlock_o;
  wire [3:0] m0_axi_awcache_o;
  wire [2:0] m0_axi_awprot_o;
  wire [3:0] m0_axi_awqos_o;
  wire m0_axi_awvalid_o;
  wire [DATA_W-1:0] m0_axi_wdata_o;
  wire [STRB_W-1:0] m0_axi_wstrb_o;
  wire m0_axi_wlast_o;
  wire m0_axi_wvalid_o;
  wire m0_axi_bready_o;
  wire [ID_W-1:0] m0_axi_arid_o;
  wire [ADDR_W-1:0] m0_axi_araddr_o;
  wire [7:0] m0_axi_arlen_o;
  wire [2:0] m0_axi_arsize_o;
  wire [1:0] m0_axi_arburst_o;
  wire m0_axi_arlock_o;
  wire [3:0] m0_axi_arcache_o;
  wire [2:0] m0_axi_arprot_o;
  wire [3:0] m0_axi_arqos_o;
  wire m0_axi_arvalid_o;
  wire m0_axi_rready_o;

  wire [ID_W-1:0] m1_axi_awid_o;
  wire [ADDR_W-1:0] m1_axi_awaddr_o;
  wire [7:0] m1_axi_awlen_o;
  wire [2:0] m1_axi_awsize_o;
  wire [1:0] m1_axi_awburst_o;
  wire m1_axi_awlock_o;
  wire [3:0] m1_axi_awcache_o;
  wire [2:0] m1_axi_awprot_o;
  wire [3:0] m1_axi_awqos_o;
  wire m1_axi_awvalid_o;
  wire [DATA_W-1:0] m1_axi_wdata_o;
  wire [STRB_W-1:0] m1_axi_wstrb_o;
  wire m1_axi_wlast_o;
  wire m1_axi_wvalid_o;
  wire m1_axi_bready_o;
  wire [ID_W-1:0] m1_axi_arid_o;
  wire [ADDR_W-1:0] m1_axi_araddr_o;
  wire [7:0] m1_axi_arlen_o;
  wire [2:0] m1_axi_arsize_o;
  wire [1:0] m1_axi_arburst_o;
  wire m1_axi_arlock_o;
  wire [3:0] m1_axi_arcache_o;
  wire [2:0] m1_axi_arprot_o;
  wire [3:0] m1_axi_arqos_o;
  wire m1_axi_arvalid_o;
  wire m1_axi_rready_o;

  wire [QUEUES-1:0] irq_o;

  gdr_top_la u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (3'b000),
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
      .s_axil_arprot_i (3'b000),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .m0_axi_awid_o   (m0_axi_awid_o),
      .m0_axi_awaddr_o (m0_axi_awaddr_o),
      .m0_axi_awlen_o  (m0_axi_awlen_o),
      .m0_axi_awsize_o (m0_axi_awsize_o),
      .m0_axi_awburst_o(m0_axi_awburst_o),
      .m0_axi_awlock_o (m0_axi_awlock_o),
      .m0_axi_awcache_o(m0_axi_awcache_o),
      .m0_axi_awprot_o (m0_axi_awprot_o),
      .m0_axi_awqos_o  (m0_axi_awqos_o),
      .m0_axi_awvalid_o(m0_axi_awvalid_o),
      .m0_axi_awready_i(bus_ready),
      .m0_axi_wdata_o  (m0_axi_wdata_o),
      .m0_axi_wstrb_o  (m0_axi_wstrb_o),
      .m0_axi_wlast_o  (m0_axi_wlast_o),
      .m0_axi_wvalid_o (m0_axi_wvalid_o),
      .m0_axi_wready_i (bus_ready),
      .m0_axi_bid_i    (bus_id),
      .m0_axi_bresp_i  (bus_resp),
      .m0_axi_bvalid_i (bus_valid),
      .m0_axi_bready_o (m0_axi_bready_o),
      .m0_axi_arid_o   (m0_axi_arid_o),
      .m0_axi_araddr_o (m0_axi_araddr_o),
      .m0_axi_arlen_o  (m0_axi_arlen_o),
      .m0_axi_arsize_o (m0_axi_arsize_o),
      .m0_axi_arburst_o(m0_axi_arburst_o),
      .m0_axi_arlock_o (m0_axi_arlock_o),
      .m0_axi_arcache_o(m0_axi_arcache_o),
      .m0_axi_arprot_o (m0_axi_arprot_o),
      .m0_axi_arqos_o  (m0_axi_arqos_o),
      .m0_axi_arvalid_o(m0_axi_arvalid_o),
      .m0_axi_arready_i(bus_ready),
      .m0_axi_rid_i    (bus_id),
      .m0_axi_rdata_i  (bus_data),
      .m0_axi_rresp_i  (bus_resp),
      .m0_axi_rlast_i  (bus_last),
      .m0_axi_rvalid_i (bus_valid),
      .m0_axi_rready_o (m0_axi_rready_o),
      .m1_axi_awid_o   (m1_axi_awid_o),
      .m1_axi_awaddr_o (m1_axi_awaddr_o),
      .m1_axi_awlen_o  (m1_axi_awlen_o),
      .m1_axi_awsize_o (m1_axi_awsize_o),
      .m1_axi_awburst_o(m1_axi_awburst_o),
      .m1_axi_awlock_o (m1_axi_awlock_o),
      .m1_axi_awcache_o(m1_axi_awcache_o),
      .m1_axi_awprot_o (m1_axi_awprot_o),
      .m1_axi_awqos_o  (m1_axi_awqos_o),
      .m1_axi_awvalid_o(m1_axi_awvalid_o),
      .m1_axi_awready_i(bus_ready),
      .m1_axi_wdata_o  (m1_axi_wdata_o),
      .m1_axi_wstrb_o  (m1_axi_wstrb_o),
      .m1_axi_wlast_o  (m1_axi_wlast_o),
      .m1_axi_wvalid_o (m1_axi_wvalid_o),
      .m1_axi_wready_i (bus_ready),
      .m1_axi_bid_i    (bus_id),
      .m1_axi_bresp_i  (bus_resp),
      .m1_axi_bvalid_i (bus_valid),
      .m1_axi_bready_o (m1_axi_bready_o),
      .m1_axi_arid_o   (m1_axi_arid_o),
      .m1_axi_araddr_o (m1_axi_araddr_o),
      .m1_axi_arlen_o  (m1_axi_arlen_o),
      .m1_axi_arsize_o (m1_axi_arsize_o),
      .m1_axi_arburst_o(m1_axi_arburst_o),
      .m1_axi_arlock_o (m1_axi_arlock_o),
      .m1_axi_arcache_o(m1_axi_arcache_o),
      .m1_axi_arprot_o (m1_axi_arprot_o),
      .m1_axi_arqos_o  (m1_axi_arqos_o),
      .m1_axi_arvalid_o(m1_axi_arvalid_o),
      .m1_axi_arready_i(bus_ready),
      .m1_axi_rid_i    (bus_id),
      .m1_axi_rdata_i  (bus_data),
      .m1_axi_rresp_i  (bus_resp),
      .m1_axi_rlast_i  (bus_last),
      .m1_axi_rvalid_i (bus_valid),
      .m1_axi_rready_o (m1_axi_rready_o),
      .irq_o           (irq_o)
  );

  // ready outputs and master valid outputs, low in reset and at two edges after
  wire [12:0] quiet_outputs = {
    s_axil_awready_o,
    s_axil_wready_o,
    s_axil_arready_o,
    m0_axi_awvalid_o,
    m0_axi_wvalid_o,
    m0_axi_arvalid_o,
    m0_axi_bready_o,
    m0_axi_rready_o,
    m1_axi_awvalid_o,
    m1_axi_wvalid_o,
    m1_axi_arvalid_o,
    m1_axi_bready_o,
    m1_axi_rready_o
  };

  // every output that is not a control output
  wire [PAYLOAD_W-1:0] payload_outputs = {
    s_axil_rdata_o,
    m0_axi_awid_o,
    m0_axi_awaddr_o,
    m0_axi_awlen_o,
    m0_axi_awsize_o,
    m0_axi_awburst_o,
    m0_axi_awlock_o,
    m0_axi_awcache_o,
    m0_axi_awprot_o,
    m0_axi_awqos_o,
    m0_axi_wdata_o,
    m0_axi_wstrb_o,
    m0_axi_wlast_o,
    m0_axi_arid_o,
    m0_axi_araddr_o,
    m0_axi_arlen_o,
    m0_axi_arsize_o,
    m0_axi_arburst_o,
    m0_axi_arlock_o,
    m0_axi_arcache_o,
    m0_axi_arprot_o,
    m0_axi_arqos_o,
    m1_axi_awid_o,
    m1_axi_awaddr_o,
    m1_axi_awlen_o,
    m1_axi_awsize_o,
    m1_axi_awburst_o,
    m1_axi_awlock_o,
    m1_axi_awcache_o,
    m1_axi_awprot_o,
    m1_axi_awqos_o,
    m1_axi_wdata_o,
    m1_axi_wstrb_o,
    m1_axi_wlast_o,
    m1_axi_arid_o,
    m1_axi_araddr_o,
    m1_axi_arlen_o,
    m1_axi_arsize_o,
    m1_axi_arburst_o,
    m1_axi_arlock_o,
    m1_axi_arcache_o,
    m1_axi_arprot_o,
    m1_axi_arqos_o
  };

  int errors = 0;
  int checks = 0;
  int cycle = 0;
  string phase = "reset";

  function automatic void expect_known(input logic [QUEUES-1:0] value, input string name);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      if (errors <= 40) begin
        $display("%s, cycle %0d: %s is %b", phase, cycle, name, value);
      end
    end
  endfunction

  task automatic check_control();
    expect_known(s_axil_awready_o, "s_axil_awready_o");
    expect_known(s_axil_wready_o, "s_axil_wready_o");
    expect_known(s_axil_bresp_o, "s_axil_bresp_o");
    expect_known(s_axil_bvalid_o, "s_axil_bvalid_o");
    expect_known(s_axil_arready_o, "s_axil_arready_o");
    expect_known(s_axil_rresp_o, "s_axil_rresp_o");
    expect_known(s_axil_rvalid_o, "s_axil_rvalid_o");
    expect_known(m0_axi_awvalid_o, "m0_axi_awvalid_o");
    expect_known(m0_axi_wvalid_o, "m0_axi_wvalid_o");
    expect_known(m0_axi_bready_o, "m0_axi_bready_o");
    expect_known(m0_axi_arvalid_o, "m0_axi_arvalid_o");
    expect_known(m0_axi_rready_o, "m0_axi_rready_o");
    expect_known(m1_axi_awvalid_o, "m1_axi_awvalid_o");
    expect_known(m1_axi_wvalid_o, "m1_axi_wvalid_o");
    expect_known(m1_axi_bready_o, "m1_axi_bready_o");
    expect_known(m1_axi_arvalid_o, "m1_axi_arvalid_o");
    expect_known(m1_axi_rready_o, "m1_axi_rready_o");
    expect_known(irq_o, "irq_o");
  endtask

  function automatic int unknown_payload_bits();
    int count = 0;
    for (int i = 0; i < PAYLOAD_W; i++) begin
      count += $isunknown(payload_outputs[i]);
    end
    return count;
  endfunction

  task automatic check_quiet();
    checks++;
    if (quiet_outputs !== '0) begin
      errors++;
      $display("%s, cycle %0d: ready and valid outputs %b, all must be low", phase, cycle,
               quiet_outputs);
    end
  endtask

  // outputs settle after the rising edge, so they are sampled on the falling one
  task automatic next_cycle();
    @(negedge clk_i);
    cycle++;
  endtask

  task automatic read_register(input logic [REG_ADDR_W-1:0] address,
                               input logic [REG_DATA_W-1:0] expected, input string name);
    int wait_cycles;
    s_axil_araddr_i = address;
    s_axil_arvalid_i = 1'b1;
    wait_cycles = 0;
    while (s_axil_arready_o !== 1'b1 && wait_cycles < READ_TIMEOUT) begin
      next_cycle();
      check_control();
      wait_cycles++;
    end
    next_cycle();
    s_axil_arvalid_i = 1'b0;
    while (s_axil_rvalid_o !== 1'b1 && wait_cycles < READ_TIMEOUT) begin
      check_control();
      next_cycle();
      wait_cycles++;
    end
    check_control();
    checks++;
    if (wait_cycles >= READ_TIMEOUT) begin
      errors++;
      $display("%s: no response to the read of %s in %0d cycles", phase, name, READ_TIMEOUT);
    end else if (s_axil_rresp_o !== 2'b00 || s_axil_rdata_o !== expected) begin
      errors++;
      $display("%s: %s reads %h with response %b, expected %h with OKAY", phase, name,
               s_axil_rdata_o, s_axil_rresp_o, expected);
    end
    next_cycle();
  endtask

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  initial begin
    rst_ni = 1'b0;
    s_axil_awaddr_i = '0;
    s_axil_awvalid_i = 1'b0;
    s_axil_wdata_i = '0;
    s_axil_wstrb_i = '0;
    s_axil_wvalid_i = 1'b0;
    s_axil_bready_i = 1'b1;
    s_axil_araddr_i = '0;
    s_axil_arvalid_i = 1'b0;
    s_axil_rready_i = 1'b1;
    bus_ready = 1'b1;
    bus_id = '0;
    bus_resp = 2'b00;
    bus_valid = 1'b0;
    bus_last = 1'b0;
    bus_data = '0;

    for (int i = 0; i < RESET_CYCLES; i++) begin
      next_cycle();
      check_control();
      check_quiet();
    end

    rst_ni = 1'b1;
    phase  = "after release";
    cycle  = 0;
    // sample n is the level that rising edge n + 1 after the release sees
    for (int i = 0; i < IDLE_CYCLES; i++) begin
      if (i != 0) begin
        next_cycle();
      end
      check_control();
      if (i < QUIET_EDGES) begin
        check_quiet();
      end
    end

    phase = "register read";
    read_register(18'h00000, ID_VALUE, "ID");
    read_register(18'h00004, CAPS_VALUE, "CAPS");

    $display("gdr_top_la_xcheck: %0d of %0d payload output bits unknown at the end (not checked)",
             unknown_payload_bits(), PAYLOAD_W);
    if (errors != 0) begin
      $display("gdr_top_la_xcheck: FAIL, %0d of %0d checks", errors, checks);
      $fatal(1);
    end
    $display("gdr_top_la_xcheck: pass, %0d checks over %0d reset and %0d later cycles", checks,
             RESET_CYCLES, cycle);
    $finish;
  end

endmodule
