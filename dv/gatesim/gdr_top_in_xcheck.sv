`timescale 1ns / 1ps

// Reset of the inline netlist in Icarus. Every register and RAM word of the
// netlist starts at X, so an output that reset does not reach stays X.

module gdr_top_in_xcheck;

  parameter int LANES = 2;
  parameter int HARQ_BYTES = 4096;

  localparam int REG_ADDR_W = 18;
  localparam int REG_DATA_W = 32;
  localparam int DATA_W = 256;
  localparam int STRB_W = DATA_W / 8;
  localparam int IN_TUSER_W = 24;
  localparam int OUT_TUSER_W = 48;
  localparam int QUEUES = 16;
  localparam int PAYLOAD_W = REG_DATA_W + DATA_W + STRB_W + OUT_TUSER_W + 1;

  localparam int RESET_CYCLES = 8;
  localparam int QUIET_EDGES = 2;
  localparam int IDLE_CYCLES = 256;
  localparam int READ_TIMEOUT = 64;

  localparam logic [REG_DATA_W-1:0] ID_VALUE = 32'h4744_5210;
  localparam logic [REG_DATA_W-1:0] CAPS_VALUE = (QUEUES << 24) | (1 << 16) | LANES;

  logic clk_i;
  logic rst_ni;

  logic [REG_ADDR_W-1:0] apb_paddr_i;
  logic apb_psel_i;
  logic apb_penable_i;
  wire apb_pready_o;
  wire [REG_DATA_W-1:0] apb_prdata_o;
  wire apb_pslverr_o;

  wire s_axis_llr_tready_o;

  wire [DATA_W-1:0] m_axis_out_tdata_o;
  wire [STRB_W-1:0] m_axis_out_tkeep_o;
  wire [OUT_TUSER_W-1:0] m_axis_out_tuser_o;
  wire m_axis_out_tlast_o;
  wire m_axis_out_tvalid_o;

  wire [QUEUES-1:0] irq_o;

  // input stream idle, output stream always ready
  gdr_top_in u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .apb_paddr_i        (apb_paddr_i),
      .apb_psel_i         (apb_psel_i),
      .apb_penable_i      (apb_penable_i),
      .apb_pwrite_i       (1'b0),
      .apb_pwdata_i       ({REG_DATA_W{1'b0}}),
      .apb_pstrb_i        (4'b0000),
      .apb_pready_o       (apb_pready_o),
      .apb_prdata_o       (apb_prdata_o),
      .apb_pslverr_o      (apb_pslverr_o),
      .s_axis_llr_tdata_i ({DATA_W{1'b0}}),
      .s_axis_llr_tkeep_i ({STRB_W{1'b0}}),
      .s_axis_llr_tuser_i ({IN_TUSER_W{1'b0}}),
      .s_axis_llr_tlast_i (1'b0),
      .s_axis_llr_tvalid_i(1'b0),
      .s_axis_llr_tready_o(s_axis_llr_tready_o),
      .m_axis_out_tdata_o (m_axis_out_tdata_o),
      .m_axis_out_tkeep_o (m_axis_out_tkeep_o),
      .m_axis_out_tuser_o (m_axis_out_tuser_o),
      .m_axis_out_tlast_o (m_axis_out_tlast_o),
      .m_axis_out_tvalid_o(m_axis_out_tvalid_o),
      .m_axis_out_tready_i(1'b1),
      .irq_o              (irq_o)
  );

  // ready outputs and the master valid output, low in reset and at two edges after
  wire [2:0] quiet_outputs = {apb_pready_o, s_axis_llr_tready_o, m_axis_out_tvalid_o};

  // every output that is not a control output
  wire [PAYLOAD_W-1:0] payload_outputs = {
    apb_prdata_o, m_axis_out_tdata_o, m_axis_out_tkeep_o, m_axis_out_tuser_o, m_axis_out_tlast_o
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
    expect_known(apb_pready_o, "apb_pready_o");
    expect_known(apb_pslverr_o, "apb_pslverr_o");
    expect_known(s_axis_llr_tready_o, "s_axis_llr_tready_o");
    expect_known(m_axis_out_tvalid_o, "m_axis_out_tvalid_o");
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

  // setup phase, then the access phase until pready
  task automatic read_register(input logic [REG_ADDR_W-1:0] address,
                               input logic [REG_DATA_W-1:0] expected, input string name);
    int wait_cycles;
    logic [REG_DATA_W-1:0] data;
    logic error;
    apb_paddr_i = address;
    apb_psel_i = 1'b1;
    apb_penable_i = 1'b0;
    next_cycle();
    check_control();
    // pready may follow penable combinationally, so it is sampled after it settles
    apb_penable_i = 1'b1;
    #0.1;
    wait_cycles = 0;
    while (apb_pready_o !== 1'b1 && wait_cycles < READ_TIMEOUT) begin
      next_cycle();
      #0.1;
      check_control();
      wait_cycles++;
    end
    data  = apb_prdata_o;
    error = apb_pslverr_o;
    next_cycle();
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;
    check_control();
    checks++;
    if (wait_cycles >= READ_TIMEOUT) begin
      errors++;
      $display("%s: no response to the read of %s in %0d cycles", phase, name, READ_TIMEOUT);
    end else if (error !== 1'b0 || data !== expected) begin
      errors++;
      $display("%s: %s reads %h with pslverr %b, expected %h without error", phase, name, data,
               error, expected);
    end
    next_cycle();
  endtask

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  initial begin
    rst_ni = 1'b0;
    apb_paddr_i = '0;
    apb_psel_i = 1'b0;
    apb_penable_i = 1'b0;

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

    $display("gdr_top_in_xcheck: %0d of %0d payload output bits unknown at the end (not checked)",
             unknown_payload_bits(), PAYLOAD_W);
    if (errors != 0) begin
      $display("gdr_top_in_xcheck: FAIL, %0d of %0d checks", errors, checks);
      $fatal(1);
    end
    $display("gdr_top_in_xcheck: pass, %0d checks over %0d reset and %0d later cycles", checks,
             RESET_CYCLES, cycle);
    $finish;
  end

endmodule
