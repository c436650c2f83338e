// flat ports around the front end, so the C++ testbench sets fields by name
module tb_rate_recovery
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [  NUM_QUEUES-1:0]             flush_active_i,
    input  logic                                disp_valid_i,
    output logic                                disp_ready_o,
    input  logic [       JID_W-1:0]             disp_jid_i,
    input  logic                                disp_bg_i,
    input  logic [        ZC_W-1:0]             disp_zc_i,
    input  logic [       ILS_W-1:0]             disp_ils_i,
    input  logic [             3:0]             disp_qm_i,
    input  logic [             1:0]             disp_rv_i,
    input  logic [         E_W-1:0]             disp_e_i,
    input  logic [       NCB_W-1:0]             disp_ncb_i,
    input  logic [       NCB_W-1:0]             disp_k0_i,
    input  logic [       NCB_W-1:0]             disp_filler_start_i,
    input  logic [         K_W-1:0]             disp_filler_i,
    input  logic [         K_W-1:0]             disp_kprime_i,
    input  logic [       COL_W-1:0]             disp_tx_cols_i,
    input  logic [   CB_PAGE_W-1:0]             disp_cb_pages_i,
    input  logic [  JOB_BEAT_W-1:0]             disp_beats_i,
    input  logic [      ITER_W-1:0]             disp_iter_limit_i,
    input  logic                                disp_et_en_i,
    input  logic [    ENGINE_W-1:0]             disp_engine_i,
    input  logic [      BANK_W-1:0]             disp_bank_i,
    input  logic [  OUT_SLOT_W-1:0]             disp_out_slot_i,
    input  logic [             1:0]             disp_harq_act_i,
    input  logic [       COL_W-1:0]             disp_stored_cols_i,
    output logic                                req_valid_o,
    input  logic                                req_ready_i,
    output logic [       JID_W-1:0]             req_jid_o,
    input  logic                                rd_valid_i,
    output logic                                rd_ready_o,
    input  logic [      BEAT_W-1:0]             rd_data_i,
    input  logic                                rd_last_i,
    input  logic                                hdr_valid_i,
    output logic                                hdr_ready_o,
    input  logic [       JID_W-1:0]             hdr_jid_i,
    input  logic [MAX_CB_PAGES-1:0]             hdr_written_i,
    input  logic                                pf_valid_i,
    output logic                                pf_ready_o,
    input  logic [      DATA_W-1:0]             pf_data_i,
    output logic                                wb_valid_o,
    input  logic                                wb_ready_i,
    output logic [       JID_W-1:0]             wb_jid_o,
    output logic [   CB_PAGE_W-1:0]             wb_page_o,
    output logic [             5:0]             wb_word_o,
    output logic                                wb_empty_o,
    output logic                                wb_last_o,
    output logic [      DATA_W-1:0]             wb_data_o,
    output logic [ NUM_ENGINES-1:0]             load_valid_o,
    output logic [ NUM_ENGINES-1:0][BANK_W-1:0] load_bank_o,
    output logic [ NUM_ENGINES-1:0][ COL_W-1:0] load_col_o,
    output logic [ NUM_ENGINES-1:0]             load_zero_o,
    output logic [LANES*POST_W-1:0]             load_data0_o,
    output logic [LANES*POST_W-1:0]             load_data1_o,
    output logic                                loaded_valid_o,
    output logic [    ENGINE_W-1:0]             loaded_engine_o,
    output logic [      BANK_W-1:0]             loaded_bank_o,
    output logic [       JID_W-1:0]             loaded_jid_o,
    output logic                                loaded_bg_o,
    output logic [       ILS_W-1:0]             loaded_ils_o,
    output logic [        ZC_W-1:0]             loaded_zc_o,
    output logic [     LAYER_W-1:0]             loaded_layers_o,
    output logic [       COL_W-1:0]             loaded_cols_o,
    output logic [      ITER_W-1:0]             loaded_iter_limit_o,
    output logic                                loaded_et_en_o,
    output logic [       COL_W-1:0]             loaded_info_cols_o,
    output logic [  OUT_SLOT_W-1:0]             loaded_out_slot_o
);

  gdr_dispatch_t dispatch;
  gdr_jid_t pool_req_jid;
  gdr_harq_pf_hdr_t pf_hdr;
  gdr_harq_wb_t wb;
  gdr_eng_job_t loaded_job;
  logic load_valid[NUM_ENGINES];
  logic [BANK_W-1:0] load_bank[NUM_ENGINES];
  logic [COL_W-1:0] load_col[NUM_ENGINES];
  logic load_zero[NUM_ENGINES];
  logic [LANES*POST_W-1:0] load_data[NUM_ENGINES];

  always_comb begin
    dispatch = '0;
    dispatch.job.jid = disp_jid_i;
    dispatch.job.bg = gdr_bg_e'(disp_bg_i);
    dispatch.job.zc = disp_zc_i;
    dispatch.job.ils = disp_ils_i;
    dispatch.job.qm = disp_qm_i;
    dispatch.job.rv = disp_rv_i;
    dispatch.job.e = disp_e_i;
    dispatch.job.ncb = disp_ncb_i;
    dispatch.job.k0 = disp_k0_i;
    dispatch.job.filler_start = disp_filler_start_i;
    dispatch.job.filler = disp_filler_i;
    dispatch.job.kprime = disp_kprime_i;
    dispatch.job.tx_cols = disp_tx_cols_i;
    dispatch.job.cb_pages = disp_cb_pages_i;
    dispatch.job.beats = disp_beats_i;
    dispatch.job.iter_limit = disp_iter_limit_i;
    dispatch.job.et_en = disp_et_en_i;
    dispatch.engine = disp_engine_i;
    dispatch.bank = disp_bank_i;
    dispatch.out_slot = disp_out_slot_i;
    dispatch.harq_act = gdr_harq_act_e'(disp_harq_act_i);
    dispatch.stored_cols = disp_stored_cols_i;
    pf_hdr.jid = hdr_jid_i;
    pf_hdr.written = hdr_written_i;
  end

  gdr_rate_recovery #(
      .LANES(LANES)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_active_i     (flush_active_i),
      .dispatch_valid_i   (disp_valid_i),
      .dispatch_ready_o   (disp_ready_o),
      .dispatch_i         (dispatch),
      .pool_rd_req_valid_o(req_valid_o),
      .pool_rd_req_ready_i(req_ready_i),
      .pool_rd_req_jid_o  (pool_req_jid),
      .pool_rd_valid_i    (rd_valid_i),
      .pool_rd_ready_o    (rd_ready_o),
      .pool_rd_data_i     (rd_data_i),
      .pool_rd_last_i     (rd_last_i),
      .pf_hdr_valid_i     (hdr_valid_i),
      .pf_hdr_ready_o     (hdr_ready_o),
      .pf_hdr_i           (pf_hdr),
      .pf_data_valid_i    (pf_valid_i),
      .pf_data_ready_o    (pf_ready_o),
      .pf_data_i          (pf_data_i),
      .wb_valid_o         (wb_valid_o),
      .wb_ready_i         (wb_ready_i),
      .wb_o               (wb),
      .load_valid_o       (load_valid),
      .load_bank_o        (load_bank),
      .load_col_o         (load_col),
      .load_zero_o        (load_zero),
      .load_data_o        (load_data),
      .loaded_valid_o     (loaded_valid_o),
      .loaded_engine_o    (loaded_engine_o),
      .loaded_bank_o      (loaded_bank_o),
      .loaded_job_o       (loaded_job)
  );

  assign req_jid_o  = pool_req_jid;
  assign wb_jid_o   = wb.jid;
  assign wb_page_o  = wb.page;
  assign wb_word_o  = wb.word;
  assign wb_empty_o = wb.empty;
  assign wb_last_o  = wb.last;
  assign wb_data_o  = wb.data;

  always_comb begin
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      load_valid_o[e] = load_valid[e];
      load_bank_o[e]  = load_bank[e];
      load_col_o[e]   = load_col[e];
      load_zero_o[e]  = load_zero[e];
    end
  end

  assign load_data0_o = load_data[0];
  assign load_data1_o = load_data[1];
  assign loaded_jid_o = loaded_job.jid;
  assign loaded_bg_o = loaded_job.bg;
  assign loaded_ils_o = loaded_job.ils;
  assign loaded_zc_o = loaded_job.zc;
  assign loaded_layers_o = loaded_job.layers;
  assign loaded_cols_o = loaded_job.cols;
  assign loaded_iter_limit_o = loaded_job.iter_limit;
  assign loaded_et_en_o = loaded_job.et_en;
  assign loaded_info_cols_o = loaded_job.info_cols;
  assign loaded_out_slot_o = loaded_job.out_slot;

endmodule
