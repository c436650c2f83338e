`include "gdr_assert.svh"

module gdr_job_parser_front
  import gdr_pkg::*;
#(
    parameter int unsigned LANES = 384,
    parameter bit INLINE = 1'b0
) (
    input  logic                            clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  gdr_queue_cfg_t                  queue_cfg_i   [NUM_QUEUES],
    input  logic           [NUM_QUEUES-1:0] flush_active_i,
    input  logic                            advance_i,
    input  logic                            desc_valid_i,
    input  gdr_jid_t                        desc_jid_i,
    input  gdr_desc_t                       desc_i,
    input  logic                            desc_error_i,
    output logic                            valid_o,
    output gdr_job_t                        job_o,
    output logic           [     NCB_W-1:0] highest_o
);

  // pipeline stages
  localparam int unsigned K0_BITS = 6;
  localparam int unsigned ST_FRONT = 5;
  localparam int unsigned ST_K0 = ST_FRONT + K0_BITS;
  localparam int unsigned STAGES = ST_K0 + 3;

  localparam int unsigned PROD_W = 23;
  localparam int unsigned DIV_W = 21;
  localparam int unsigned POS_W = NCB_W + 1;

  localparam logic [E_W-1:0] E_LIMIT = E_W'(E_MAX);
  localparam logic [TBS_W-1:0] TB_CRC16_MAX = 21'd3824;

  typedef struct packed {
    gdr_jid_t             jid;
    gdr_desc_t            desc;
    logic                 bus_error;
    logic                 seq_fit;
    logic [POOL_PAGE_W:0] pool_share;
    logic [ITER_W-1:0]    iter_eff;

    // field checks
    logic             zc_ok;
    logic [ILS_W-1:0] ils;
    logic             qm_ok;
    logic             e_ok;
    logic             ncb_ok;
    logic             iter_ok;
    logic             addr_ok;

    // segmentation
    logic                  a_ok;
    logic                  single_cb;
    logic [TBS_W:0]        b;
    logic [PROD_W-1:0]     c_upper;
    logic [PROD_W-1:0]     c_lower;
    logic [PROD_W-1:0]     c_limit;
    logic [ZC_W-1:0]       zc_prev;
    logic [4:0]            kb_seg;
    logic                  c_ok;
    logic                  bg_ok;
    logic [PROD_W-1:0]     b_prime;
    logic signed [K_W+1:0] kprime;
    logic [K_W-1:0]        k;
    logic [PROD_W-1:0]     kc_product;
    logic                  zc_min_ok;
    logic signed [POS_W:0] fill_start;
    logic [POS_W-1:0]      fill_end;

    // rate-matching geometry
    logic [NCB_W-1:0]   n_full;
    logic [DIV_W-1:0]   remainder;
    logic [K0_BITS-1:0] quotient;
    logic [NCB_W-1:0]   k0;
    logic [POS_W+1:0]   last_plain;
    logic [POS_W+1:0]   last_filler;
    logic [POS_W+1:0]   last_after;
    logic [POS_W:0]     avail;
    logic [POS_W:0]     fill_ahead;
    logic               k0_before_fill;
    logic               k0_in_fill;
    logic               plain_before_fill;
    logic [NCB_W-1:0]   highest;

    // outputs
    logic [CB_PAGE_W-1:0]  cb_pages;
    logic [JOB_BEAT_W-1:0] beats;
    logic                  tb_crc16;
    gdr_status_e           status;
  } ctx_t;

  ctx_t                  ctx_q        [    STAGES];
  ctx_t                  ctx_d        [    STAGES];
  logic [    STAGES-1:0] valid_q;
  logic                  accept;

  // code-block sequence per queue
  logic [NUM_QUEUES-1:0] seq_active_q;
  logic [      CB_W-1:0] seq_next_q   [NUM_QUEUES];
  logic [     TBS_W-1:0] seq_tbs_q    [NUM_QUEUES];
  logic [      CB_W-1:0] seq_count_q  [NUM_QUEUES];
  logic                  seq_fit;
  logic [   QUEUE_W-1:0] in_queue;

  assign accept   = desc_valid_i && advance_i;
  assign in_queue = desc_jid_i.queue;

  function automatic logic mod3_zero(input logic [E_W-1:0] value);
    logic [4:0] digits;
    logic [2:0] fold;
    logic [2:0] rest;
    digits = '0;
    for (int i = 0; i < E_W; i += 2) begin
      digits += (i + 1 < E_W) ? {3'b0, value[i+1], value[i]} : {4'b0, value[i]};
    end
    fold = {1'b0, digits[1:0]} + {1'b0, digits[3:2]} + {2'b0, digits[4]};
    rest = {1'b0, fold[1:0]} + {2'b0, fold[2]};
    return (rest == 3'd0) || (rest == 3'd3);
  endfunction

  function automatic logic [ZC_W-1:0] lifting_prev(input logic [ZC_W-1:0] zc);
    logic [ZC_W-1:0] prev;
    prev = '0;
    for (int i = 1; i < gdr_bg_pkg::NUM_LIFTING_SIZES; i++) begin
      if (zc == gdr_bg_pkg::LIFTING_SIZES[i]) begin
        prev = gdr_bg_pkg::LIFTING_SIZES[i-1];
      end
    end
    return prev;
  endfunction

  function automatic logic [5:0] k0_factor(input gdr_bg_e bg, input logic [1:0] rv);
    logic [5:0] factor;
    unique case (rv)
      2'd0: factor = 6'd0;
      2'd1: factor = (bg == BG1) ? 6'd17 : 6'd13;
      2'd2: factor = (bg == BG1) ? 6'd33 : 6'd25;
      default: factor = (bg == BG1) ? 6'd56 : 6'd43;
    endcase
    return factor;
  endfunction

  // sequence check at acceptance
  always_comb begin
    seq_fit = (desc_i.cb_index == '0);
    if (seq_active_q[in_queue] && !flush_active_i[in_queue] && (seq_next_q[in_queue] == desc_i.cb_index) &&
        (seq_tbs_q[in_queue] == desc_i.tbs) && (seq_count_q[in_queue] == desc_i.cb_count)) begin
      seq_fit = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_active_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        seq_next_q[q]  <= '0;
        seq_tbs_q[q]   <= '0;
        seq_count_q[q] <= '0;
      end
    end else begin
      seq_active_q <= seq_active_q & ~flush_active_i;
      if (accept && !desc_error_i && seq_fit && !flush_active_i[in_queue]) begin
        seq_active_q[in_queue] <= ({1'b0, desc_i.cb_index} + 1'b1) < {1'b0, desc_i.cb_count};
        seq_next_q[in_queue]   <= desc_i.cb_index + 1'b1;
        if (desc_i.cb_index == '0) begin
          seq_tbs_q[in_queue]   <= desc_i.tbs;
          seq_count_q[in_queue] <= desc_i.cb_count;
        end
      end
    end
  end

  // stage 0: capture
  always_comb begin
    ctx_d[0] = '0;
    ctx_d[0].jid = desc_jid_i;
    ctx_d[0].desc = desc_i;
    ctx_d[0].bus_error = desc_error_i;
    ctx_d[0].seq_fit = seq_fit;
    ctx_d[0].pool_share = queue_cfg_i[in_queue].pool_share;
    ctx_d[0].iter_eff = (desc_i.iter_limit < queue_cfg_i[in_queue].iter_cap) ?
        desc_i.iter_limit : queue_cfg_i[in_queue].iter_cap;
  end

  // stage 1: field checks and constant products
  always_comb begin
    gdr_bg_pkg::gdr_zc_info_t zc_info;
    logic [TBS_W-1:0] tbs;
    logic [ZC_W-1:0] zc;
    logic [E_W-1:0] e;
    logic [NCB_W-1:0] ncb;
    logic [PROD_W-1:0] c_step;
    logic [PROD_W-1:0] pool_llrs;
    logic e_mod_ok;
    logic qm1;
    logic qm2;
    logic qm4;
    logic qm6;
    logic qm8;
    logic bg1;

    ctx_d[1] = ctx_q[0];
    tbs = ctx_q[0].desc.tbs;
    zc = ctx_q[0].desc.zc;
    e = ctx_q[0].desc.e;
    ncb = ctx_q[0].desc.ncb;
    bg1 = (ctx_q[0].desc.bg == BG1);

    zc_info = gdr_bg_pkg::gdr_zc_lookup(zc);
    ctx_d[1].zc_ok = zc_info.valid && (32'(zc) <= LANES);
    ctx_d[1].ils = zc_info.ils;
    ctx_d[1].zc_prev = lifting_prev(zc);

    qm1 = (ctx_q[0].desc.qm == 4'd1);
    qm2 = (ctx_q[0].desc.qm == 4'd2);
    qm4 = (ctx_q[0].desc.qm == 4'd4);
    qm6 = (ctx_q[0].desc.qm == 4'd6);
    qm8 = (ctx_q[0].desc.qm == 4'd8);
    ctx_d[1].qm_ok = qm1 || qm2 || qm4 || qm6 || qm8;

    // transport block size and code-block count
    ctx_d[1].a_ok = (tbs != '0) && (tbs[2:0] == 3'b000);
    ctx_d[1].b = {1'b0, tbs} + ((tbs > TB_CRC16_MAX) ? (TBS_W + 1)'(24) : (TBS_W + 1)'(16));
    ctx_d[1].tb_crc16 = (tbs <= TB_CRC16_MAX);
    c_step = bg1 ? PROD_W'(BG1_KB * 384 - 24) : PROD_W'(BG2_KB * 384 - 24);
    ctx_d[1].c_upper = PROD_W'(ctx_q[0].desc.cb_count) * c_step;
    ctx_d[1].c_lower = PROD_W'(ctx_q[0].desc.cb_count - 1'b1) * c_step;
    ctx_d[1].c_limit = PROD_W'(255) * c_step;
    ctx_d[1].b_prime = PROD_W'(ctx_q[0].desc.cb_count) * PROD_W'(24);
    if (bg1) begin
      ctx_d[1].kb_seg = 5'd22;
    end else if (tbs > 21'd624) begin
      ctx_d[1].kb_seg = 5'd10;
    end else if (tbs > 21'd544) begin
      ctx_d[1].kb_seg = 5'd9;
    end else if (tbs > 21'd176) begin
      ctx_d[1].kb_seg = 5'd8;
    end else begin
      ctx_d[1].kb_seg = 5'd6;
    end
    ctx_d[1].k = bg1 ? K_W'(zc * 22) : K_W'(zc * 10);

    // circular buffer size
    ctx_d[1].n_full = bg1 ? NCB_W'(zc * 66) : NCB_W'(zc * 50);
    ctx_d[1].ncb_ok = (ncb >= (bg1 ? NCB_W'(zc * 24) : NCB_W'(zc * 12))) &&
        (ncb <= (bg1 ? NCB_W'(zc * 66) : NCB_W'(zc * 50)));
    ctx_d[1].remainder = DIV_W'(k0_factor(ctx_q[0].desc.bg, ctx_q[0].desc.rv)) * DIV_W'(ncb);

    // rate-matching output length, span check follows in stage 2
    unique case (1'b1)
      qm2: e_mod_ok = (e[0] == 1'b0);
      qm4: e_mod_ok = (e[1:0] == 2'b00);
      qm6: e_mod_ok = (e[0] == 1'b0) && mod3_zero(e);
      qm8: e_mod_ok = (e[2:0] == 3'b000);
      default: e_mod_ok = 1'b1;
    endcase
    pool_llrs = PROD_W'(ctx_q[0].pool_share) << 11;
    ctx_d[1].e_ok = (e != '0) && e_mod_ok && (e <= E_LIMIT) && (PROD_W'(e) <= pool_llrs);

    ctx_d[1].iter_ok = (ctx_q[0].iter_eff != '0);
    ctx_d[1].addr_ok = INLINE || ((ctx_q[0].desc.llr_addr[4:0] == '0) &&
        (ctx_q[0].desc.out_addr[4:0] == '0));

    // derived sizes
    ctx_d[1].cb_pages = CB_PAGE_W'(1);
    for (int page = 1; page < MAX_CB_PAGES; page++) begin
      if (ncb > NCB_W'(page * HARQ_PAGE_LLRS)) begin
        ctx_d[1].cb_pages = CB_PAGE_W'(page + 1);
      end
    end
    ctx_d[1].beats = JOB_BEAT_W'(({1'b0, e} + (E_W + 1)'(31)) >> 5);
  end

  // stage 2: segmentation bounds
  always_comb begin
    logic [PROD_W-1:0] b;
    logic [PROD_W-1:0] kcb;
    logic signed [NCB_W+1:0] span;

    ctx_d[2] = ctx_q[1];
    b = PROD_W'(ctx_q[1].b);
    kcb = (ctx_q[1].desc.bg == BG1) ? PROD_W'(K_MAX) : PROD_W'(BG2_KB * 384);
    ctx_d[2].single_cb = (b <= kcb);
    if (b <= kcb) begin
      ctx_d[2].c_ok = (ctx_q[1].desc.cb_count == CB_W'(1));
      ctx_d[2].bg_ok = 1'b1;
      ctx_d[2].b_prime = b;
    end else begin
      ctx_d[2].c_ok = (ctx_q[1].desc.cb_count != '0) && (ctx_q[1].c_lower < b) &&
          (b <= ctx_q[1].c_upper);
      ctx_d[2].bg_ok = (b <= ctx_q[1].c_limit);
      ctx_d[2].b_prime = b + ctx_q[1].b_prime;
    end
    ctx_d[2].kprime = $signed({2'b00, ctx_q[1].k}) - $signed({2'b00, ctx_q[1].desc.filler});
    span = $signed({2'b00, ctx_q[1].desc.ncb}) - $signed({3'b000, ctx_q[1].desc.filler});
    if ((span <= 0) || ((PROD_W'(ctx_q[1].desc.e)) > (PROD_W'(span) << 5))) begin
      ctx_d[2].e_ok = 1'b0;
    end
  end

  // stage 3: code-block size products
  always_comb begin
    logic [PROD_W-1:0] kb_zc;
    logic [PROD_W-1:0] kb_zc_prev;
    logic [PROD_W-1:0] kprime;

    ctx_d[3] = ctx_q[2];
    kprime = PROD_W'(ctx_q[2].kprime);
    ctx_d[3].kc_product = PROD_W'(ctx_q[2].desc.cb_count) * PROD_W'(kprime);
    kb_zc = PROD_W'(ctx_q[2].kb_seg) * PROD_W'(ctx_q[2].desc.zc);
    kb_zc_prev = PROD_W'(ctx_q[2].kb_seg) * PROD_W'(ctx_q[2].zc_prev);
    ctx_d[3].zc_min_ok = (ctx_q[2].kprime > 0) && (kb_zc >= kprime) && (kb_zc_prev < kprime);
    ctx_d[3].fill_start = $signed({ctx_q[2].kprime[K_W+1], ctx_q[2].kprime}) -
        $signed({(POS_W - ZC_W)'(0), ctx_q[2].desc.zc, 1'b0});
    ctx_d[3].fill_end = POS_W'(ctx_q[2].k) - POS_W'({ctx_q[2].desc.zc, 1'b0});
  end

  // stage 4: status in check order
  always_comb begin
    logic seg_ok;

    ctx_d[4] = ctx_q[3];
    seg_ok = ctx_q[3].a_ok && ctx_q[3].c_ok && ctx_q[3].zc_min_ok &&
        (ctx_q[3].kc_product == ctx_q[3].b_prime);
    if (ctx_q[3].bus_error) begin
      ctx_d[4].status = ST_ERR_DESC_BUS;
    end else if (!ctx_q[3].zc_ok) begin
      ctx_d[4].status = ST_ERR_ZC;
    end else if (!ctx_q[3].qm_ok) begin
      ctx_d[4].status = ST_ERR_QM;
    end else if (ctx_q[3].a_ok && !ctx_q[3].single_cb && !ctx_q[3].bg_ok) begin
      ctx_d[4].status = ST_ERR_BG;
    end else if (!seg_ok) begin
      ctx_d[4].status = ST_ERR_FILLER;
    end else if (!ctx_q[3].ncb_ok) begin
      ctx_d[4].status = ST_ERR_NCB;
    end else if (!ctx_q[3].e_ok) begin
      ctx_d[4].status = ST_ERR_E;
    end else if (!ctx_q[3].seq_fit) begin
      ctx_d[4].status = ST_ERR_CB_SEQ;
    end else if (!ctx_q[3].iter_ok) begin
      ctx_d[4].status = ST_ERR_ITER;
    end else if (!ctx_q[3].addr_ok) begin
      ctx_d[4].status = ST_ERR_ADDR;
    end else begin
      ctx_d[4].status = ST_OK;
    end
    ctx_d[4].quotient = '0;
  end

  // k0 quotient floor(n * Ncb / N), one restoring step per stage
  for (genvar step = 0; step < K0_BITS; step++) begin : g_k0_div
    localparam int unsigned BIT = K0_BITS - 1 - step;
    always_comb begin
      logic [DIV_W-1:0] trial;
      ctx_d[ST_FRONT+step] = ctx_q[ST_FRONT+step-1];
      trial = DIV_W'(ctx_q[ST_FRONT+step-1].n_full) << BIT;
      if (ctx_q[ST_FRONT+step-1].remainder >= trial) begin
        ctx_d[ST_FRONT+step].remainder = ctx_q[ST_FRONT+step-1].remainder - trial;
        ctx_d[ST_FRONT+step].quotient[BIT] = 1'b1;
      end
    end
  end

  // k0 and the filler span relative to it
  always_comb begin
    logic [NCB_W-1:0] k0;
    logic [  POS_W:0] fill_start;
    logic [  POS_W:0] fill_end;

    ctx_d[ST_K0] = ctx_q[ST_K0-1];
    k0 = NCB_W'(ctx_q[ST_K0-1].quotient * ctx_q[ST_K0-1].desc.zc);
    ctx_d[ST_K0].k0 = k0;
    fill_start = (POS_W + 1)'(ctx_q[ST_K0-1].fill_start);
    fill_end = {1'b0, ctx_q[ST_K0-1].fill_end};
    ctx_d[ST_K0].k0_before_fill = ({2'b00, k0} < fill_start);
    ctx_d[ST_K0].k0_in_fill = ({2'b00, k0} < fill_end);
    ctx_d[ST_K0].last_plain = (POS_W + 2)'(k0) + (POS_W + 2)'(ctx_q[ST_K0-1].desc.e) - 1'b1;
    ctx_d[ST_K0].last_after = (POS_W + 2)'(fill_end) + (POS_W + 2)'(ctx_q[ST_K0-1].desc.e) - 1'b1;
    ctx_d[ST_K0].avail = (POS_W + 1)'(ctx_q[ST_K0-1].desc.ncb) - (POS_W + 1)'(k0);
    if ({2'b00, k0} <= fill_start) begin
      ctx_d[ST_K0].fill_ahead = (POS_W + 1)'(ctx_q[ST_K0-1].desc.filler);
    end else if ({2'b00, k0} < fill_end) begin
      ctx_d[ST_K0].fill_ahead = fill_end - (POS_W + 1)'(k0);
    end else begin
      ctx_d[ST_K0].fill_ahead = '0;
    end
  end

  // end of the walk without wrapping
  always_comb begin
    ctx_d[ST_K0+1] = ctx_q[ST_K0];
    ctx_d[ST_K0+1].avail = ctx_q[ST_K0].avail - ctx_q[ST_K0].fill_ahead;
    ctx_d[ST_K0+1].plain_before_fill =
        (ctx_q[ST_K0].last_plain < (POS_W + 2)'(ctx_q[ST_K0].fill_start));
    ctx_d[ST_K0+1].last_filler = ctx_q[ST_K0].last_plain + (POS_W + 2)'(ctx_q[ST_K0].desc.filler);
  end

  // highest position reached
  always_comb begin
    // the position keeps two bits above Ncb for the compares, and only the low bits are stored
    /* verilator lint_off UNUSEDSIGNAL */
    logic [POS_W+1:0] last;
    /* verilator lint_on UNUSEDSIGNAL */

    ctx_d[ST_K0+2] = ctx_q[ST_K0+1];
    if (ctx_q[ST_K0+1].k0_before_fill) begin
      last = ctx_q[ST_K0+1].plain_before_fill ? ctx_q[ST_K0+1].last_plain :
          ctx_q[ST_K0+1].last_filler;
    end else if (ctx_q[ST_K0+1].k0_in_fill) begin
      last = ctx_q[ST_K0+1].last_after;
    end else begin
      last = ctx_q[ST_K0+1].last_plain;
    end
    // the walk wraps, or ends below Ncb so the upper bits of last are zero
    if ((POS_W + 1)'(ctx_q[ST_K0+1].desc.e) >= ctx_q[ST_K0+1].avail) begin
      ctx_d[ST_K0+2].highest = ctx_q[ST_K0+1].desc.ncb - 1'b1;
    end else begin
      ctx_d[ST_K0+2].highest = last[NCB_W-1:0];
    end
  end

  // stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (advance_i) begin
      valid_q <= {valid_q[STAGES-2:0], desc_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        ctx_q[stage] <= ctx_d[stage];
      end
    end
  end

  // job fields known so far
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    ctx_t last;
    /* verilator lint_on UNUSEDSIGNAL */
    last = ctx_q[STAGES-1];
    job_o = '0;
    job_o.jid = last.jid;
    job_o.tag = last.desc.tag;
    job_o.status = last.status;
    job_o.bg = last.desc.bg;
    job_o.zc = last.desc.zc;
    job_o.ils = last.ils;
    job_o.qm = last.desc.qm;
    job_o.rv = last.desc.rv;
    job_o.e = last.desc.e;
    job_o.ncb = last.desc.ncb;
    job_o.k0 = last.k0;
    job_o.filler_start = NCB_W'(last.fill_start);
    job_o.filler = last.desc.filler;
    job_o.kprime = K_W'(last.kprime);
    job_o.cb_pages = last.cb_pages;
    job_o.beats = last.beats;
    job_o.cb_count = last.desc.cb_count;
    job_o.cb_index = last.desc.cb_index;
    job_o.tbs = last.desc.tbs;
    job_o.tb_crc16 = last.tb_crc16;
    job_o.harq_proc = last.desc.harq_proc;
    job_o.ndi = last.desc.ndi;
    job_o.harq_en = last.desc.harq_en;
    job_o.et_en = last.desc.et_en;
    job_o.iter_limit = last.iter_eff;
    job_o.generation = last.desc.generation;
    // host addresses have no meaning in the inline build and are cleared there
    job_o.llr_addr = INLINE ? '0 : last.desc.llr_addr;
    job_o.out_addr = INLINE ? '0 : last.desc.out_addr;
  end

  assign highest_o = ctx_q[STAGES-1].highest;
  assign valid_o   = valid_q[STAGES-1];

  `GDR_ASSERT_HOLD(part_hold, valid_o, advance_i, {job_o, highest_o})
  `GDR_ASSERT_KNOWN(valid_known, valid_o)
  `GDR_ASSERT_KNOWN(advance_known, advance_i)
  `GDR_ASSERT_KNOWN(desc_valid_known, desc_valid_i)
  `GDR_ASSERT(desc_known, desc_valid_i |-> !$isunknown({desc_jid_i, desc_error_i}))

endmodule
