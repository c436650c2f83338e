`include "gdr_assert.svh"

module gdr_regs
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter bit INLINE = 1'b0
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // register bus
    input  logic                  req_valid_i,
    output logic                  req_ready_o,
    input  logic                  req_write_i,
    input  logic [REG_ADDR_W-1:0] req_addr_i,
    input  logic [REG_DATA_W-1:0] req_wdata_i,
    input  logic [           3:0] req_wstrb_i,
    output logic                  rsp_valid_o,
    input  logic                  rsp_ready_i,
    output logic [REG_DATA_W-1:0] rsp_rdata_o,
    output logic                  rsp_error_o,

    // configuration
    output gdr_queue_cfg_t                 queue_cfg_o [NUM_QUEUES],
    output logic           [  CYCLE_W-1:0] quantum_o,
    output logic           [  CYCLE_W-1:0] fe_quantum_o,
    output logic           [   ADDR_W-1:0] harq_base_o,
    output logic           [HARQ_PAGE_W:0] harq_pages_o,

    // events
    output logic                  doorbell_valid_o,
    output logic [   QUEUE_W-1:0] doorbell_queue_o,
    output logic [          15:0] doorbell_index_o,
    output logic                  cpl_ci_valid_o,
    output logic [   QUEUE_W-1:0] cpl_ci_queue_o,
    output logic [          15:0] cpl_ci_index_o,
    output logic [NUM_QUEUES-1:0] flush_req_o,

    // ring windows
    output logic                  win_req_valid_o,
    input  logic                  win_req_ready_i,
    output logic                  win_req_write_o,
    output logic [REG_ADDR_W-1:0] win_req_addr_o,
    output logic [REG_DATA_W-1:0] win_req_wdata_o,
    input  logic                  win_rsp_valid_i,
    input  logic [REG_DATA_W-1:0] win_rsp_rdata_i,

    // status
    input gdr_queue_status_t                  queue_status_i[NUM_QUEUES],
    input logic              [NUM_QUEUES-1:0] irq_status_i,
    input logic              [          31:0] drop_count_i,
    input logic              [ HARQ_PAGE_W:0] free_pages_i,

    // error events and the error interrupt
    input  logic [     ERR_W-1:0] err_set_i[NUM_QUEUES],
    output logic [NUM_QUEUES-1:0] err_irq_o
);

  localparam logic [31:0] ID_VALUE = 32'h4744_5210;
  localparam logic [CYCLE_W-1:0] QUANTUM_MIN = CYCLE_W'(1024);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DECODE,
    ST_EXEC,
    ST_WINDOW,
    ST_RESPOND
  } state_e;

  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_GLOBAL,
    AREA_QUEUE,
    AREA_STATS,
    AREA_DESC_WIN,
    AREA_CPL_WIN,
    AREA_ERROR,
    AREA_ERR_SUMMARY
  } area_e;

  state_e                  state_q;
  logic                    write_q;
  logic   [REG_ADDR_W-1:0] addr_q;
  logic   [REG_DATA_W-1:0] wdata_q;
  logic   [           3:0] wstrb_q;
  area_e                   area_q;
  logic   [   QUEUE_W-1:0] queue_q;
  logic   [           5:0] offset_q;
  logic   [REG_DATA_W-1:0] rdata_q;
  logic                    error_q;
  logic   [REG_DATA_W-1:0] read_value;
  logic                    read_hit;
  logic                    win_valid_q;
  logic   [          31:0] byte_mask;

  // global registers
  logic   [   CYCLE_W-1:0] quantum_q;
  logic   [   CYCLE_W-1:0] fe_quantum_q;
  logic   [    ADDR_W-1:0] harq_base_q;
  logic   [ HARQ_PAGE_W:0] harq_pages_q;

  // per-queue registers
  logic   [NUM_QUEUES-1:0] enable_q;
  logic   [           7:0] weight_q         [NUM_QUEUES];
  logic   [ HARQ_PAGE_W:0] harq_quota_q     [NUM_QUEUES];
  logic   [ POOL_PAGE_W:0] pool_share_q     [NUM_QUEUES];
  logic   [  OUT_SLOT_W:0] slot_limit_q     [NUM_QUEUES];
  logic   [    ITER_W-1:0] iter_cap_q       [NUM_QUEUES];
  logic   [           4:0] desc_log2_q      [NUM_QUEUES];
  logic   [           4:0] cpl_log2_q       [NUM_QUEUES];
  logic   [    ADDR_W-1:0] desc_base_q      [NUM_QUEUES];
  logic   [    ADDR_W-1:0] cpl_base_q       [NUM_QUEUES];
  logic   [           7:0] irq_count_q      [NUM_QUEUES];
  logic   [          15:0] irq_timer_q      [NUM_QUEUES];
  logic   [     ERR_W-1:0] err_status_q     [NUM_QUEUES];
  logic   [     ERR_W-1:0] err_enable_q     [NUM_QUEUES];
  logic   [     ERR_W-1:0] err_clear        [NUM_QUEUES];

  // events
  logic                    doorbell_valid_q;
  logic                    cpl_ci_valid_q;
  logic   [          15:0] event_index_q;
  logic   [   QUEUE_W-1:0] event_queue_q;
  logic   [NUM_QUEUES-1:0] flush_req_q;

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (value & mask);
  endfunction

  // clamp after the byte lanes are merged
  function automatic logic [CYCLE_W-1:0] clamp_quantum(input logic [CYCLE_W-1:0] value);
    return (value < QUANTUM_MIN) ? QUANTUM_MIN : value;
  endfunction

  assign byte_mask   = {{8{wstrb_q[3]}}, {8{wstrb_q[2]}}, {8{wstrb_q[1]}}, {8{wstrb_q[0]}}};

  // one access at a time
  assign req_ready_o = (state_q == ST_IDLE) && rst_ni;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      write_q <= 1'b0;
      addr_q <= '0;
      wdata_q <= '0;
      wstrb_q <= '0;
      area_q <= AREA_NONE;
      queue_q <= '0;
      offset_q <= '0;
      rdata_q <= '0;
      error_q <= 1'b0;
      win_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (req_valid_i) begin
            state_q <= ST_DECODE;
            write_q <= req_write_i;
            addr_q  <= req_addr_i;
            wdata_q <= req_wdata_i;
            wstrb_q <= req_wstrb_i;
          end
        end
        ST_DECODE: begin
          state_q  <= ST_EXEC;
          area_q   <= AREA_NONE;
          queue_q  <= '0;
          offset_q <= addr_q[5:0];
          if (addr_q[1:0] != 2'b00) begin
            area_q <= AREA_NONE;
          end else if (addr_q < REG_QUEUE_BASE) begin
            area_q <= AREA_GLOBAL;
          end else if (addr_q < REG_STATS_BASE) begin
            area_q  <= AREA_QUEUE;
            queue_q <= addr_q[9:6] - REG_QUEUE_BASE[9:6];
          end else if (addr_q < REG_STATS_BASE + 18'(NUM_QUEUES * REG_STATS_STRIDE)) begin
            area_q   <= AREA_STATS;
            queue_q  <= addr_q[8:5] - REG_STATS_BASE[8:5];
            offset_q <= {1'b0, addr_q[4:0]};
          end else if ((addr_q >= REG_ERR_BASE) &&
                       (addr_q < REG_ERR_BASE + 18'(NUM_QUEUES * REG_ERR_STRIDE))) begin
            area_q   <= AREA_ERROR;
            queue_q  <= addr_q[6:3];
            offset_q <= {3'd0, addr_q[2:0]};
          end else if (addr_q == REG_ERR_SUMMARY) begin
            area_q <= AREA_ERR_SUMMARY;
          end else if (INLINE && (addr_q[17:15] == 3'b010)) begin
            area_q <= AREA_DESC_WIN;
          end else if (INLINE && (addr_q[17:13] == 5'b10000)) begin
            area_q <= AREA_CPL_WIN;
          end
        end
        ST_EXEC: begin
          rdata_q <= '0;
          error_q <= 1'b0;
          state_q <= ST_RESPOND;
          if ((area_q == AREA_DESC_WIN) || ((area_q == AREA_CPL_WIN) && !write_q)) begin
            state_q <= ST_WINDOW;
            win_valid_q <= 1'b1;
          end else if (area_q == AREA_CPL_WIN) begin
            rdata_q <= '0;
          end else if (!read_hit) begin
            error_q <= 1'b1;
          end else if (!write_q) begin
            rdata_q <= read_value;
          end
        end
        ST_WINDOW: begin
          if (win_valid_q && win_req_ready_i) begin
            win_valid_q <= 1'b0;
          end
          if (win_rsp_valid_i) begin
            state_q <= ST_RESPOND;
            rdata_q <= write_q ? '0 : win_rsp_rdata_i;
          end
        end
        ST_RESPOND: begin
          if (rsp_ready_i) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign rsp_valid_o = (state_q == ST_RESPOND);
  assign rsp_rdata_o = rdata_q;
  assign rsp_error_o = error_q;

  assign win_req_valid_o = win_valid_q;
  assign win_req_write_o = write_q;
  assign win_req_addr_o = addr_q;
  assign win_req_wdata_o = wdata_q;

  // read mux and address map
  always_comb begin
    gdr_queue_status_t status;
    read_value = '0;
    read_hit = 1'b0;
    status = queue_status_i[queue_q];
    unique case (area_q)
      AREA_GLOBAL: begin
        read_hit = 1'b1;
        unique case (addr_q[7:0])
          REG_ID[7:0]: read_value = ID_VALUE;
          REG_CAPS[7:0]: read_value = {8'(NUM_QUEUES), 7'd0, INLINE, 6'd0, 10'(LANES)};
          REG_CTRL[7:0]: read_value = '0;
          REG_STATUS[7:0]: begin
            for (int q = 0; q < NUM_QUEUES; q++) begin
              read_value[q] = queue_status_i[q].flushing;
              read_value[16+q] = queue_status_i[q].flush_done;
            end
          end
          REG_QUANTUM[7:0]: read_value = 32'(quantum_q);
          REG_FE_QUANTUM[7:0]: read_value = 32'(fe_quantum_q);
          REG_HARQ_BASE_LO[7:0]: read_value = harq_base_q[31:0];
          REG_HARQ_BASE_HI[7:0]: read_value = harq_base_q[63:32];
          REG_HARQ_PAGES[7:0]: read_value = 32'(harq_pages_q);
          REG_IRQ_STATUS[7:0]: read_value = {err_irq_o, irq_status_i};
          REG_DROP_COUNT[7:0]: read_value = drop_count_i;
          REG_FREE_PAGES[7:0]: read_value = 32'(free_pages_i);
          default: read_hit = 1'b0;
        endcase
      end
      AREA_QUEUE: begin
        read_hit = 1'b1;
        unique case (offset_q)
          REG_Q_CTRL: read_value = {29'd0, status.flush_done, status.flushing, enable_q[queue_q]};
          REG_Q_WEIGHT: read_value = 32'(weight_q[queue_q]);
          REG_Q_HARQ_QUOTA: read_value = 32'(harq_quota_q[queue_q]);
          REG_Q_POOL_SHARE: read_value = 32'(pool_share_q[queue_q]);
          REG_Q_SLOT_LIMIT: read_value = 32'(slot_limit_q[queue_q]);
          REG_Q_ITER_CAP: read_value = 32'(iter_cap_q[queue_q]);
          REG_Q_DESC_PI: read_value = 32'(status.desc_pi);
          REG_Q_DESC_CI: read_value = 32'(status.desc_ci);
          REG_Q_CPL_PI: read_value = 32'(status.cpl_pi);
          REG_Q_CPL_CI: read_value = 32'(status.cpl_ci);
          REG_Q_RING_CFG: read_value = {19'd0, cpl_log2_q[queue_q], 3'd0, desc_log2_q[queue_q]};
          REG_Q_DESC_BASE_LO: read_value = desc_base_q[queue_q][31:0];
          REG_Q_DESC_BASE_HI: read_value = desc_base_q[queue_q][63:32];
          REG_Q_CPL_BASE_LO: read_value = cpl_base_q[queue_q][31:0];
          REG_Q_CPL_BASE_HI: read_value = cpl_base_q[queue_q][63:32];
          REG_Q_IRQ_CFG: read_value = {irq_timer_q[queue_q], 8'd0, irq_count_q[queue_q]};
          default: read_hit = 1'b0;
        endcase
      end
      AREA_STATS: begin
        read_hit = 1'b1;
        unique case (offset_q)
          6'h00:   read_value = status.completed;
          6'h04:   read_value = status.errors;
          6'h08:   read_value = status.harq_not_stored;
          6'h0C:   read_value = status.cycles;
          default: read_hit = 1'b0;
        endcase
      end
      AREA_ERROR: begin
        read_hit = 1'b1;
        unique case (offset_q[2:0])
          REG_E_STATUS: read_value = 32'(err_status_q[queue_q]);
          REG_E_IRQ_EN: read_value = 32'(err_enable_q[queue_q]);
          default: read_hit = 1'b0;
        endcase
      end
      AREA_ERR_SUMMARY: begin
        read_hit = 1'b1;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          read_value[q] = |err_status_q[q];
        end
      end
      default: read_hit = 1'b0;
    endcase
  end

  // register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quantum_q <= QUANTUM_MIN;
      fe_quantum_q <= QUANTUM_MIN;
      harq_base_q <= '0;
      harq_pages_q <= '0;
      enable_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        weight_q[q] <= 8'd1;
        harq_quota_q[q] <= '0;
        pool_share_q[q] <= (POOL_PAGE_W + 1)'(32);
        slot_limit_q[q] <= (OUT_SLOT_W + 1)'(4);
        iter_cap_q[q] <= ITER_W'(ITER_MAX);
        desc_log2_q[q] <= 5'd5;
        cpl_log2_q[q] <= 5'd5;
        desc_base_q[q] <= '0;
        cpl_base_q[q] <= '0;
        irq_count_q[q] <= 8'd1;
        irq_timer_q[q] <= '0;
        err_enable_q[q] <= '0;
      end
      doorbell_valid_q <= 1'b0;
      cpl_ci_valid_q <= 1'b0;
      event_index_q <= '0;
      event_queue_q <= '0;
      flush_req_q <= '0;
    end else begin
      doorbell_valid_q <= 1'b0;
      cpl_ci_valid_q <= 1'b0;
      flush_req_q <= '0;
      if ((state_q == ST_EXEC) && write_q && read_hit) begin
        if (area_q == AREA_GLOBAL) begin
          unique case (addr_q[7:0])
            REG_CTRL[7:0]: begin
              if (wstrb_q[0] && wdata_q[0]) begin
                flush_req_q <= '1;
              end
            end
            REG_QUANTUM[7:0]:
            quantum_q <= clamp_quantum(CYCLE_W'(merge(32'(quantum_q), wdata_q, byte_mask)));
            REG_FE_QUANTUM[7:0]:
            fe_quantum_q <= clamp_quantum(CYCLE_W'(merge(32'(fe_quantum_q), wdata_q, byte_mask)));
            REG_HARQ_BASE_LO[7:0]:
            harq_base_q[31:0] <= merge(harq_base_q[31:0], wdata_q, byte_mask) & 32'hffff_ffe0;
            REG_HARQ_BASE_HI[7:0]:
            harq_base_q[63:32] <= merge(harq_base_q[63:32], wdata_q, byte_mask);
            REG_HARQ_PAGES[7:0]:
            harq_pages_q <= (HARQ_PAGE_W + 1)'(merge(32'(harq_pages_q), wdata_q, byte_mask));
            default: ;
          endcase
        end else if (area_q == AREA_QUEUE) begin
          unique case (offset_q)
            REG_Q_CTRL: begin
              if (wstrb_q[0]) begin
                enable_q[queue_q] <= wdata_q[0];
                flush_req_q[queue_q] <= wdata_q[1];
              end
            end
            REG_Q_WEIGHT:
            weight_q[queue_q] <= 8'(merge(32'(weight_q[queue_q]), wdata_q, byte_mask));
            REG_Q_HARQ_QUOTA:
            harq_quota_q[queue_q] <= (HARQ_PAGE_W + 1)'(merge(
                32'(harq_quota_q[queue_q]), wdata_q, byte_mask
            ));
            REG_Q_POOL_SHARE:
            pool_share_q[queue_q] <= (POOL_PAGE_W + 1)'(merge(
                32'(pool_share_q[queue_q]), wdata_q, byte_mask
            ));
            REG_Q_SLOT_LIMIT:
            slot_limit_q[queue_q] <= (OUT_SLOT_W + 1)'(merge(
                32'(slot_limit_q[queue_q]), wdata_q, byte_mask
            ));
            REG_Q_ITER_CAP:
            iter_cap_q[queue_q] <= ITER_W'(merge(32'(iter_cap_q[queue_q]), wdata_q, byte_mask));
            REG_Q_DESC_PI: begin
              if (wstrb_q[1:0] == 2'b11) begin
                doorbell_valid_q <= 1'b1;
                event_queue_q <= queue_q;
                event_index_q <= wdata_q[15:0];
              end
            end
            REG_Q_CPL_CI: begin
              if (wstrb_q[1:0] == 2'b11) begin
                cpl_ci_valid_q <= 1'b1;
                event_queue_q  <= queue_q;
                event_index_q  <= wdata_q[15:0];
              end
            end
            REG_Q_RING_CFG: begin
              if (wstrb_q[0]) begin
                desc_log2_q[queue_q] <= wdata_q[4:0];
              end
              if (wstrb_q[1]) begin
                cpl_log2_q[queue_q] <= wdata_q[12:8];
              end
            end
            REG_Q_DESC_BASE_LO:
            desc_base_q[queue_q][31:0] <= merge(
                desc_base_q[queue_q][31:0], wdata_q, byte_mask
            ) & 32'hffff_ffc0;
            REG_Q_DESC_BASE_HI:
            desc_base_q[queue_q][63:32] <= merge(desc_base_q[queue_q][63:32], wdata_q, byte_mask);
            REG_Q_CPL_BASE_LO:
            cpl_base_q[queue_q][31:0] <= merge(
                cpl_base_q[queue_q][31:0], wdata_q, byte_mask
            ) & 32'hffff_ffe0;
            REG_Q_CPL_BASE_HI:
            cpl_base_q[queue_q][63:32] <= merge(cpl_base_q[queue_q][63:32], wdata_q, byte_mask);
            REG_Q_IRQ_CFG: begin
              if (wstrb_q[0]) begin
                irq_count_q[queue_q] <= wdata_q[7:0];
              end
              if (wstrb_q[2]) begin
                irq_timer_q[queue_q][7:0] <= wdata_q[23:16];
              end
              if (wstrb_q[3]) begin
                irq_timer_q[queue_q][15:8] <= wdata_q[31:24];
              end
            end
            default: ;
          endcase
        end else if ((area_q == AREA_ERROR) && (offset_q[2:0] == REG_E_IRQ_EN) && wstrb_q[0]) begin
          err_enable_q[queue_q] <= wdata_q[ERR_W-1:0];
        end
      end
    end
  end

  // sticky error status, write one to clear; an event in the cycle of the clear stays set
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      err_clear[q] = '0;
      if ((state_q == ST_EXEC) && write_q && (area_q == AREA_ERROR) &&
          (offset_q[2:0] == REG_E_STATUS) && (queue_q == QUEUE_W'(q)) && wstrb_q[0]) begin
        err_clear[q] = wdata_q[ERR_W-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        err_status_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        err_status_q[q] <= (err_status_q[q] & ~err_clear[q]) | err_set_i[q];
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      err_irq_o[q] = |(err_status_q[q] & err_enable_q[q]);
    end
  end

  // outputs
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_cfg_o[q].enable = enable_q[q];
      queue_cfg_o[q].weight = weight_q[q];
      queue_cfg_o[q].harq_quota = harq_quota_q[q];
      queue_cfg_o[q].pool_share = pool_share_q[q];
      queue_cfg_o[q].slot_limit = slot_limit_q[q];
      queue_cfg_o[q].iter_cap = iter_cap_q[q];
      queue_cfg_o[q].desc_ring_log2 = desc_log2_q[q];
      queue_cfg_o[q].cpl_ring_log2 = cpl_log2_q[q];
      queue_cfg_o[q].desc_base = desc_base_q[q];
      queue_cfg_o[q].cpl_base = cpl_base_q[q];
      queue_cfg_o[q].irq_count = irq_count_q[q];
      queue_cfg_o[q].irq_timer = irq_timer_q[q];
    end
  end

  assign quantum_o = quantum_q;
  assign fe_quantum_o = fe_quantum_q;
  assign harq_base_o = harq_base_q;
  assign harq_pages_o = harq_pages_q;
  assign doorbell_valid_o = doorbell_valid_q;
  assign doorbell_queue_o = event_queue_q;
  assign doorbell_index_o = event_index_q;
  assign cpl_ci_valid_o = cpl_ci_valid_q;
  assign cpl_ci_queue_o = event_queue_q;
  assign cpl_ci_index_o = event_index_q;
  assign flush_req_o = flush_req_q;

`ifndef SYNTHESIS
  logic [NUM_QUEUES*ERR_W-1:0] err_status_flat;
  logic [NUM_QUEUES*ERR_W-1:0] err_kept_flat;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      err_status_flat[q*ERR_W+:ERR_W] = err_status_q[q];
      err_kept_flat[q*ERR_W+:ERR_W]   = err_status_q[q] & ~err_clear[q];
    end
  end

  `GDR_ASSERT(err_sticky, 1'b1 |=> ((err_status_flat & $past(err_kept_flat)) == $past
                          (err_kept_flat)))
`endif

  `GDR_ASSERT_HOLD(rsp_hold, rsp_valid_o, rsp_ready_i, {rsp_rdata_o, rsp_error_o})
  `GDR_ASSERT_HOLD(win_hold, win_req_valid_o, win_req_ready_i, {win_req_write_o, win_req_addr_o,
                                                                win_req_wdata_o})
  `GDR_ASSERT(win_rsp_expected, win_rsp_valid_i |-> (state_q == ST_WINDOW))
  `GDR_ASSERT(one_event, !(doorbell_valid_o && cpl_ci_valid_o))
  `GDR_ASSERT(quantum_min, (quantum_o >= QUANTUM_MIN) && (fe_quantum_o >= QUANTUM_MIN))
  `GDR_ASSERT_KNOWN(req_ready_known, req_ready_o)
  `GDR_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o)

endmodule
