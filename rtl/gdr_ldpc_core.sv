`include "gdr_assert.svh"

module gdr_ldpc_core
  import gdr_pkg::*;
  import gdr_ldpc_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // bank load from the front end
    input  logic                             load_valid_i,
    input  logic          [      BANK_W-1:0] load_bank_i,
    input  logic          [       COL_W-1:0] load_col_i,
    input  logic                             load_zero_i,
    input  logic          [LANES*POST_W-1:0] load_data_i,
    // job start
    input  logic                             start_valid_i,
    output logic                             start_ready_o,
    input  logic          [      BANK_W-1:0] start_bank_i,
    input  gdr_eng_job_t                     start_job_i,
    // end of decoding
    output logic                             done_valid_o,
    output gdr_eng_done_t                    done_o,
    // hard-decision readout
    output logic                             rd_valid_o,
    input  logic                             rd_ready_i,
    output logic          [  OUT_SLOT_W-1:0] rd_slot_o,
    output logic          [       COL_W-1:0] rd_col_o,
    output logic          [       LANES-1:0] rd_bits_o,
    output logic                             rd_last_o,
    output logic                             bank_free_valid_o,
    output logic          [      BANK_W-1:0] bank_free_o,
    output logic                             busy_o
);

  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam logic [CYCLE_W-1:0] CYCLE_LIMIT = '1;

  // job control
  gdr_ldpc_state_e state_q;
  gdr_eng_job_t job_q;
  logic [BANK_W-1:0] bank_q;
  logic job_start_q;
  logic [LANES-1:0] lane_mask_q;
  logic [CYCLE_W-1:0] cycles_q;
  logic [DRAIN_W-1:0] drain_q;
  logic [ITER_W-1:0] iterations_q;
  logic converged_q;
  logic start_fire;
  logic readout_job_ready;
  logic readout_busy;

  logic finish;
  logic [ITER_W-1:0] finish_iter;
  logic finish_converged;

  logic live_q;

  // no start is accepted while reset is asserted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign start_ready_o = live_q && (state_q == ENG_IDLE) && readout_job_ready;
  assign start_fire = start_valid_i && start_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ENG_IDLE;
      job_q <= '0;
      bank_q <= '0;
      job_start_q <= 1'b0;
      lane_mask_q <= '0;
      cycles_q <= '0;
      drain_q <= '0;
      iterations_q <= '0;
      converged_q <= 1'b0;
      done_valid_o <= 1'b0;
      done_o <= '0;
    end else begin
      job_start_q  <= start_fire;
      done_valid_o <= 1'b0;
      if (cycles_q != CYCLE_LIMIT) begin
        cycles_q <= cycles_q + 1'b1;
      end

      case (state_q)
        ENG_IDLE: begin
          if (start_fire) begin
            state_q <= ENG_DECODE;
            job_q <= start_job_i;
            bank_q <= start_bank_i;
            cycles_q <= CYCLE_W'(1);
            for (int unsigned lane = 0; lane < LANES; lane++) begin
              lane_mask_q[lane] <= (ZC_W'(lane) < start_job_i.zc);
            end
          end
        end
        ENG_DECODE: begin
          if (finish) begin
            state_q <= ENG_DRAIN;
            drain_q <= DRAIN_W'(DRAIN_CYCLES);
            iterations_q <= finish_iter;
            converged_q <= finish_converged;
          end
        end
        ENG_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == DRAIN_W'(1)) begin
            state_q <= ENG_IDLE;
            done_valid_o <= 1'b1;
            done_o.jid <= job_q.jid;
            done_o.bank <= bank_q;
            done_o.out_slot <= job_q.out_slot;
            done_o.iterations <= iterations_q;
            done_o.converged <= converged_q;
            done_o.cycles <= (cycles_q == CYCLE_LIMIT) ? cycles_q : cycles_q + 1'b1;
          end
        end
        default: state_q <= ENG_IDLE;
      endcase
    end
  end

  // layer schedule
  logic halt;
  logic slot_free;
  logic edge_valid;
  gdr_ldpc_edge_t layer_edge;

  gdr_ldpc_fetch u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (job_start_q),
      .bg_i        (job_q.bg),
      .ils_i       (job_q.ils),
      .zc_i        (job_q.zc),
      .layers_i    (job_q.layers),
      .iter_limit_i(job_q.iter_limit),
      .halt_i      (halt),
      .slot_free_i (slot_free),
      .edge_valid_o(edge_valid),
      .edge_o      (layer_edge)
  );

  logic read_valid;
  gdr_ldpc_read_t read;
  logic [COL_W-1:0] read_col;
  logic [SHIFT_W-1:0] read_shift;
  logic write_valid;
  gdr_ldpc_write_t write;
  logic parity_valid;
  logic [ENG_SLOT_W-1:0] parity_slot;
  logic parity_fail;
  logic change_valid;
  logic [ENG_SLOT_W-1:0] change_slot;
  logic change;

  gdr_ldpc_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (job_start_q),
      .et_en_i       (job_q.et_en),
      .layers_i      (job_q.layers),
      .edge_valid_i  (edge_valid),
      .edge_i        (layer_edge),
      .slot_free_o   (slot_free),
      .halt_o        (halt),
      .rd_valid_o    (read_valid),
      .rd_o          (read),
      .rd_col_o      (read_col),
      .rd_shift_o    (read_shift),
      .wr_valid_o    (write_valid),
      .wr_o          (write),
      .parity_valid_i(parity_valid),
      .parity_slot_i (parity_slot),
      .parity_fail_i (parity_fail),
      .change_valid_i(change_valid),
      .change_slot_i (change_slot),
      .change_i      (change),
      .finish_o      (finish),
      .finish_iter_o (finish_iter),
      .converged_o   (finish_converged)
  );

  // rotation of every stored column
  logic [ZC_W-1:0] rotation_q[BANKS_PER_ENGINE][MAX_COLS];

  // write-back pipeline
  logic write_valid_q[1:2];
  logic [COL_W-1:0] write_col_q[1:2];
  logic [SHIFT_W-1:0] write_shift_q[1:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q[1] <= 1'b0;
      write_valid_q[2] <= 1'b0;
    end else begin
      write_valid_q[1] <= write_valid;
      write_valid_q[2] <= write_valid_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    write_col_q[1]   <= write.col;
    write_shift_q[1] <= write.shift;
    write_col_q[2]   <= write_col_q[1];
    write_shift_q[2] <= write_shift_q[1];
  end

  // read issue: relative rotation and forwarding of in-flight write-backs
  logic [ZC_W-1:0] stored_rotation;
  gdr_ldpc_fwd_e read_fwd;
  logic [ZC_W-1:0] relative_shift;
  logic lanes_valid_q;
  gdr_ldpc_read_t lanes_read_q;
  logic [ZC_W-1:0] lanes_shift_q;
  gdr_ldpc_fwd_e lanes_fwd_q;

  always_comb begin
    if (write_valid_q[1] && (write_col_q[1] == read_col)) begin
      stored_rotation = write_shift_q[1];
      read_fwd = FWD_WRITE;
    end else if (write_valid_q[2] && (write_col_q[2] == read_col)) begin
      stored_rotation = write_shift_q[2];
      read_fwd = FWD_DELAY;
    end else begin
      stored_rotation = rotation_q[bank_q][read_col];
      read_fwd = FWD_NONE;
    end
    if (read_shift >= stored_rotation) begin
      relative_shift = read_shift - stored_rotation;
    end else begin
      relative_shift = read_shift + job_q.zc - stored_rotation;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lanes_valid_q <= 1'b0;
      lanes_fwd_q   <= FWD_NONE;
    end else begin
      lanes_valid_q <= read_valid;
      lanes_fwd_q   <= read_valid ? read_fwd : FWD_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    lanes_read_q  <= read;
    lanes_shift_q <= relative_shift;
  end

  // posterior banks
  logic readout_rd_en;
  logic [BANK_W-1:0] readout_bank;
  logic [COL_W-1:0] readout_col;
  logic [BANKS_PER_ENGINE-1:0][LANES-1:0] bank_hard;
  logic [LANES*POST_W-1:0] bank_rd_data[BANKS_PER_ENGINE];
  logic [LANES*POST_W-1:0] lanes_wr_data;
  logic decoding;

  assign decoding = (state_q != ENG_IDLE);

  for (genvar bank = 0; bank < BANKS_PER_ENGINE; bank++) begin : g_bank
    logic decode_here;
    logic readout_here;
    logic load_here;
    logic rd_en;
    logic [COL_W-1:0] rd_addr;
    logic wr_en;
    logic [COL_W-1:0] wr_addr;
    logic [LANES*POST_W-1:0] wr_data;

    assign decode_here = decoding && (bank_q == BANK_W'(bank));
    assign readout_here = readout_rd_en && (readout_bank == BANK_W'(bank));
    assign load_here = load_valid_i && (load_bank_i == BANK_W'(bank));
    assign rd_en = (decode_here && read_valid) || readout_here;
    assign rd_addr = readout_here ? readout_col : read_col;
    assign wr_en = load_here || (decode_here && write_valid_q[2]);
    assign wr_addr = load_here ? load_col_i : write_col_q[2];
    assign wr_data = !load_here ? lanes_wr_data : (load_zero_i ? '0 : load_data_i);

    gdr_ram_1r1w #(
        .WIDTH(LANES * POST_W),
        .DEPTH(MAX_COLS)
    ) u_bank_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(bank_rd_data[bank]),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data)
    );

    for (genvar lane = 0; lane < LANES; lane++) begin : g_hard
      assign bank_hard[bank][lane] = bank_rd_data[bank][lane*POST_W+POST_W-1];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned col = 0; col < MAX_COLS; col++) begin
          rotation_q[bank][col] <= '0;
        end
      end else if (load_here) begin
        rotation_q[bank][load_col_i] <= '0;
      end else if (decode_here && write_valid_q[2]) begin
        rotation_q[bank][write_col_q[2]] <= write_shift_q[2];
      end
    end

    `GDR_ASSERT(a_single_read, !(decode_here && read_valid && readout_here))
  end

  // lanes
  gdr_ldpc_lane_array #(
      .LANES(LANES)
  ) u_lane_array (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .zc_i          (job_q.zc),
      .lane_mask_i   (lane_mask_q),
      .rd_valid_i    (lanes_valid_q),
      .rd_i          (lanes_read_q),
      .rd_shift_i    (lanes_shift_q),
      .rd_fwd_i      (lanes_fwd_q),
      .rd_data_i     (bank_rd_data[bank_q]),
      .wr_valid_i    (write_valid),
      .wr_slot_i     (write.slot),
      .wr_pos_i      (write.pos),
      .wr_data_o     (lanes_wr_data),
      .parity_valid_o(parity_valid),
      .parity_slot_o (parity_slot),
      .parity_fail_o (parity_fail),
      .change_valid_o(change_valid),
      .change_slot_o (change_slot),
      .change_o      (change)
  );

  // readout of finished banks
  gdr_ldpc_readout_job_t readout_job;

  assign readout_job.bank = bank_q;
  assign readout_job.out_slot = job_q.out_slot;
  assign readout_job.info_cols = job_q.info_cols;
  assign readout_job.zc = job_q.zc;

  gdr_ldpc_readout #(
      .LANES(LANES)
  ) u_readout (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_valid_i      (done_valid_o),
      .job_ready_o      (readout_job_ready),
      .job_i            (readout_job),
      .ram_rd_en_o      (readout_rd_en),
      .ram_bank_o       (readout_bank),
      .ram_col_o        (readout_col),
      .rotation_i       (rotation_q[readout_bank][readout_col]),
      .hard_i           (bank_hard),
      .rd_valid_o       (rd_valid_o),
      .rd_ready_i       (rd_ready_i),
      .rd_slot_o        (rd_slot_o),
      .rd_col_o         (rd_col_o),
      .rd_bits_o        (rd_bits_o),
      .rd_last_o        (rd_last_o),
      .bank_free_valid_o(bank_free_valid_o),
      .bank_free_o      (bank_free_o),
      .busy_o           (readout_busy)
  );

  assign busy_o = decoding || readout_busy;

  // bank ownership
  `GDR_ASSERT(a_load_not_decoding, (load_valid_i && decoding) |-> (load_bank_i != bank_q))
  `GDR_ASSERT(a_load_not_readout, (load_valid_i && readout_rd_en) |-> (load_bank_i != readout_bank))
  `GDR_ASSERT(a_start_bank_range, start_valid_i |-> (32'(start_bank_i) < BANKS_PER_ENGINE))
  `GDR_ASSERT(a_load_bank_range, load_valid_i |-> (32'(load_bank_i) < BANKS_PER_ENGINE))
  `GDR_ASSERT_HOLD(a_start_hold, start_valid_i, start_ready_o, {start_bank_i, start_job_i})
  `GDR_ASSERT(
      a_start_job_legal,
      start_fire |-> ((start_job_i.iter_limit != '0) && (start_job_i.zc != '0) && (32'(start_job_i.zc) <= LANES) && (start_job_i.layers >= LAYER_W'(CORE_PARITY_COLS))))

  // scoreboard: a read never meets a write-back that cannot be forwarded yet
  `GDR_ASSERT(a_read_not_in_write, (read_valid && write_valid) |-> (read_col != write.col))
  `GDR_COVER(c_forward_write, lanes_valid_q && (lanes_fwd_q == FWD_WRITE))
  `GDR_COVER(c_forward_delay, lanes_valid_q && (lanes_fwd_q == FWD_DELAY))
  `GDR_ASSERT(a_read_active_col, read_valid |-> (read_col < job_q.cols))
  `GDR_ASSERT(
      a_iterations_range,
      done_valid_o |-> ((done_o.iterations != '0) && (done_o.iterations <= job_q.iter_limit)))
  `GDR_ASSERT(a_done_single, done_valid_o |=> !done_valid_o)

endmodule
