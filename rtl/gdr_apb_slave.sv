`include "gdr_assert.svh"

module gdr_apb_slave
  import gdr_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // APB slave
    input  logic [REG_ADDR_W-1:0] apb_paddr_i,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [REG_DATA_W-1:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    output logic                  apb_pready_o,
    output logic [REG_DATA_W-1:0] apb_prdata_o,
    output logic                  apb_pslverr_o,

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

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_REQUEST,
    ST_WAIT,
    ST_DONE
  } state_e;

  state_e                  state_q;
  logic   [REG_DATA_W-1:0] rdata_q;
  logic                    error_q;

  // the access phase is held by the master until pready, so it is forwarded as is
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      rdata_q <= '0;
      error_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (apb_psel_i && apb_penable_i) begin
            state_q <= ST_REQUEST;
          end
        end
        ST_REQUEST: begin
          if (req_ready_i) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (rsp_valid_i) begin
            state_q <= ST_DONE;
            rdata_q <= rsp_rdata_i;
            error_q <= rsp_error_i;
          end
        end
        ST_DONE: state_q <= ST_IDLE;
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign req_valid_o = (state_q == ST_REQUEST);
  assign req_write_o = apb_pwrite_i;
  assign req_addr_o = apb_paddr_i;
  assign req_wdata_o = apb_pwdata_i;
  assign req_wstrb_o = apb_pwrite_i ? apb_pstrb_i : 4'b0000;
  assign rsp_ready_o = (state_q == ST_WAIT);

  assign apb_pready_o = (state_q == ST_DONE);
  assign apb_prdata_o = (state_q == ST_DONE) ? rdata_q : '0;
  assign apb_pslverr_o = (state_q == ST_DONE) && error_q;

  `GDR_ASSERT(access_held,
              (state_q == ST_REQUEST) || (state_q == ST_WAIT) |-> apb_psel_i && apb_penable_i)
  `GDR_ASSERT(access_after_setup, apb_psel_i && apb_penable_i && (state_q == ST_IDLE) |-> $past
                                  (apb_psel_i))
  `GDR_ASSERT(rsp_only_when_waiting, rsp_valid_i |-> (state_q == ST_WAIT))
  `GDR_ASSERT_HOLD(req_hold, req_valid_o, req_ready_i, {req_write_o, req_addr_o, req_wdata_o,
                                                        req_wstrb_o})
  `GDR_ASSERT_KNOWN(pready_known, apb_pready_o)

endmodule
