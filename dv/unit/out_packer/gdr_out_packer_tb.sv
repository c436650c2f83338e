module gdr_out_packer_tb
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter bit INLINE = 1'b0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NUM_QUEUES-1:0] flush_active_i,
    input logic [          31:0] noise_i,

    input  logic                  register_valid_i,
    output logic                  register_ready_o,
    input  logic [   QUEUE_W-1:0] reg_queue_i,
    input  logic [    SLOT_W-1:0] reg_slot_i,
    input  logic [     TAG_W-1:0] reg_tag_i,
    input  logic [           4:0] reg_status_i,
    input  logic [OUT_SLOT_W-1:0] reg_out_slot_i,
    input  logic [      ZC_W-1:0] reg_zc_i,
    input  logic [       K_W-1:0] reg_kprime_i,
    input  logic [      CB_W-1:0] reg_cb_count_i,
    input  logic [      CB_W-1:0] reg_cb_index_i,
    input  logic [     TBS_W-1:0] reg_tbs_i,
    input  logic                  reg_tb_crc16_i,
    input  logic [    PROC_W-1:0] reg_harq_proc_i,
    input  logic [    ADDR_W-1:0] reg_out_addr_i,

    input logic [NUM_ENGINES-1:0]                 done_valid_i,
    input logic [NUM_ENGINES-1:0][OUT_SLOT_W-1:0] done_slot_i,
    input logic [NUM_ENGINES-1:0][    ITER_W-1:0] done_iterations_i,
    input logic [NUM_ENGINES-1:0]                 done_converged_i,
    input logic [NUM_ENGINES-1:0][   CYCLE_W-1:0] done_cycles_i,

    input  logic [NUM_ENGINES-1:0]                 rd_valid_i,
    output logic [NUM_ENGINES-1:0]                 rd_ready_o,
    input  logic [NUM_ENGINES-1:0][OUT_SLOT_W-1:0] rd_slot_i,
    input  logic [NUM_ENGINES-1:0][     COL_W-1:0] rd_col_i,
    input  logic [NUM_ENGINES-1:0][     LANES-1:0] rd_bits_i,
    input  logic [NUM_ENGINES-1:0]                 rd_last_i,

    input  logic               harq_done_valid_i,
    output logic               harq_done_ready_o,
    input  logic [QUEUE_W-1:0] harq_done_queue_i,
    input  logic [ SLOT_W-1:0] harq_done_slot_i,
    input  logic               harq_done_error_i,
    input  logic               harq_done_stored_i,

    output logic               harq_tb_valid_o,
    input  logic               harq_tb_ready_i,
    output logic [QUEUE_W-1:0] harq_tb_queue_o,
    output logic [ SLOT_W-1:0] harq_tb_slot_o,
    output logic [ PROC_W-1:0] harq_tb_proc_o,
    output logic               harq_tb_crc_ok_o,

    output logic                  slot_free_valid_o,
    output logic [OUT_SLOT_W-1:0] slot_free_o,

    // packer beats, driven into the egress in the inline build
    output logic               out_valid_o,
    output logic               out_ready_o,
    input  logic               out_ready_i,
    output logic [ DATA_W-1:0] out_data_o,
    output logic [ STRB_W-1:0] out_keep_o,
    output logic [ ADDR_W-1:0] out_addr_o,
    output logic [QUEUE_W-1:0] out_queue_o,
    output logic [ SLOT_W-1:0] out_slot_o,
    output logic [  TAG_W-1:0] out_tag_o,
    output logic [        4:0] out_status_o,
    output logic               out_cb_crc_ok_o,
    output logic               out_tb_crc_ok_o,
    output logic               out_chunk_last_o,
    output logic               out_tb_last_o,
    input  logic               out_done_valid_i,
    input  logic               out_done_error_i,

    output logic [     DATA_W-1:0] m_axis_tdata_o,
    output logic [     STRB_W-1:0] m_axis_tkeep_o,
    output logic [OUT_TUSER_W-1:0] m_axis_tuser_o,
    output logic                   m_axis_tlast_o,
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,

    output logic               cpl_valid_o,
    input  logic               cpl_ready_i,
    output logic [  TAG_W-1:0] cpl_tag_o,
    output logic [        4:0] cpl_status_o,
    output logic               cpl_cb_crc_ok_o,
    output logic               cpl_tb_crc_ok_o,
    output logic               cpl_tb_last_o,
    output logic               cpl_harq_stored_o,
    output logic               cpl_converged_o,
    output logic [ ITER_W-1:0] cpl_iterations_o,
    output logic [QUEUE_W-1:0] cpl_queue_o,
    output logic [       15:0] cpl_ring_index_o,
    output logic [CYCLE_W-1:0] cpl_cycles_o
);

  gdr_dispatch_t                   register_job;
  logic                            done_valid     [NUM_ENGINES];
  gdr_eng_done_t                   done           [NUM_ENGINES];
  logic                            rd_valid       [NUM_ENGINES];
  logic                            rd_ready       [NUM_ENGINES];
  logic           [OUT_SLOT_W-1:0] rd_slot        [NUM_ENGINES];
  logic           [     COL_W-1:0] rd_col         [NUM_ENGINES];
  logic           [     LANES-1:0] rd_bits        [NUM_ENGINES];
  logic                            rd_last        [NUM_ENGINES];
  gdr_harq_done_t                  harq_done;
  gdr_harq_tb_t                    harq_tb;
  gdr_out_beat_t                   out_beat;
  logic                            out_valid;
  logic                            out_ready;
  logic                            out_done_valid;
  logic                            out_done_error;
  gdr_cpl_t                        cpl;

  // fields the packer ignores carry noise
  always_comb begin
    register_job = gdr_dispatch_t'({($bits(gdr_dispatch_t) / 32 + 1) {noise_i}});
    register_job.job.jid.queue = reg_queue_i;
    register_job.job.jid.slot = reg_slot_i;
    register_job.job.tag = reg_tag_i;
    register_job.job.status = gdr_status_e'(reg_status_i);
    register_job.job.zc = reg_zc_i;
    register_job.job.kprime = reg_kprime_i;
    register_job.job.cb_count = reg_cb_count_i;
    register_job.job.cb_index = reg_cb_index_i;
    register_job.job.tbs = reg_tbs_i;
    register_job.job.tb_crc16 = reg_tb_crc16_i;
    register_job.job.harq_proc = reg_harq_proc_i;
    register_job.job.out_addr = reg_out_addr_i;
    register_job.out_slot = reg_out_slot_i;
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    always_comb begin
      done_valid[engine] = done_valid_i[engine];
      done[engine] = gdr_eng_done_t'({($bits(gdr_eng_done_t) / 32 + 1) {noise_i}});
      done[engine].out_slot = done_slot_i[engine];
      done[engine].iterations = done_iterations_i[engine];
      done[engine].converged = done_converged_i[engine];
      done[engine].cycles = done_cycles_i[engine];
      rd_valid[engine] = rd_valid_i[engine];
      rd_slot[engine] = rd_slot_i[engine];
      rd_col[engine] = rd_col_i[engine];
      rd_bits[engine] = rd_bits_i[engine];
      rd_last[engine] = rd_last_i[engine];
      rd_ready_o[engine] = rd_ready[engine];
    end
  end

  always_comb begin
    harq_done.jid.queue = harq_done_queue_i;
    harq_done.jid.slot = harq_done_slot_i;
    harq_done.error = harq_done_error_i;
    harq_done.stored = harq_done_stored_i;
  end

  gdr_out_packer #(
      .LANES(LANES)
  ) u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_active_i   (flush_active_i),
      .register_valid_i (register_valid_i),
      .register_ready_o (register_ready_o),
      .register_i       (register_job),
      .done_valid_i     (done_valid),
      .done_i           (done),
      .rd_valid_i       (rd_valid),
      .rd_ready_o       (rd_ready),
      .rd_slot_i        (rd_slot),
      .rd_col_i         (rd_col),
      .rd_bits_i        (rd_bits),
      .rd_last_i        (rd_last),
      .harq_done_valid_i(harq_done_valid_i),
      .harq_done_ready_o(harq_done_ready_o),
      .harq_done_i      (harq_done),
      .harq_tb_valid_o  (harq_tb_valid_o),
      .harq_tb_ready_i  (harq_tb_ready_i),
      .harq_tb_o        (harq_tb),
      .slot_free_valid_o(slot_free_valid_o),
      .slot_free_o      (slot_free_o),
      .out_valid_o      (out_valid),
      .out_ready_i      (out_ready),
      .out_o            (out_beat),
      .out_done_valid_i (out_done_valid),
      .out_done_error_i (out_done_error),
      .cpl_valid_o      (cpl_valid_o),
      .cpl_ready_i      (cpl_ready_i),
      .cpl_o            (cpl)
  );

  if (INLINE) begin : g_inline
    gdr_stream_egress u_egress (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .out_valid_i     (out_valid),
        .out_ready_o     (out_ready),
        .out_i           (out_beat),
        .out_done_valid_o(out_done_valid),
        .out_done_error_o(out_done_error),
        .m_axis_tdata_o  (m_axis_tdata_o),
        .m_axis_tkeep_o  (m_axis_tkeep_o),
        .m_axis_tuser_o  (m_axis_tuser_o),
        .m_axis_tlast_o  (m_axis_tlast_o),
        .m_axis_tvalid_o (m_axis_tvalid_o),
        .m_axis_tready_i (m_axis_tready_i)
    );
  end else begin : g_lookaside
    assign out_ready = out_ready_i;
    assign out_done_valid = out_done_valid_i;
    assign out_done_error = out_done_error_i;
    assign m_axis_tdata_o = '0;
    assign m_axis_tkeep_o = '0;
    assign m_axis_tuser_o = '0;
    assign m_axis_tlast_o = 1'b0;
    assign m_axis_tvalid_o = 1'b0;
  end

  assign out_valid_o = out_valid;
  assign out_ready_o = out_ready;
  assign out_data_o = out_beat.data;
  assign out_keep_o = out_beat.keep;
  assign out_addr_o = out_beat.addr;
  assign out_queue_o = out_beat.jid.queue;
  assign out_slot_o = out_beat.jid.slot;
  assign out_tag_o = out_beat.tag;
  assign out_status_o = out_beat.status;
  assign out_cb_crc_ok_o = out_beat.cb_crc_ok;
  assign out_tb_crc_ok_o = out_beat.tb_crc_ok;
  assign out_chunk_last_o = out_beat.chunk_last;
  assign out_tb_last_o = out_beat.tb_last;

  assign harq_tb_queue_o = harq_tb.jid.queue;
  assign harq_tb_slot_o = harq_tb.jid.slot;
  assign harq_tb_proc_o = harq_tb.proc;
  assign harq_tb_crc_ok_o = harq_tb.crc_ok;

  assign cpl_tag_o = cpl.tag;
  assign cpl_status_o = cpl.status;
  assign cpl_cb_crc_ok_o = cpl.cb_crc_ok;
  assign cpl_tb_crc_ok_o = cpl.tb_crc_ok;
  assign cpl_tb_last_o = cpl.tb_last;
  assign cpl_harq_stored_o = cpl.harq_stored;
  assign cpl_converged_o = cpl.converged;
  assign cpl_iterations_o = cpl.iterations;
  assign cpl_queue_o = cpl.queue;
  assign cpl_ring_index_o = cpl.ring_index;
  assign cpl_cycles_o = cpl.cycles;

endmodule
