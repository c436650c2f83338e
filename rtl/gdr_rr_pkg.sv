package gdr_rr_pkg;

  import gdr_pkg::*;

  // staging and prefetch layout: column c, block k holds lanes 64k to 64k + 63
  localparam int unsigned BLOCK_LANES = 64;
  localparam int unsigned BLOCK_SHIFT = 6;
  localparam int unsigned NB_W = 3;
  localparam int unsigned WORD_W = 9;
  localparam int unsigned BUF_COLS = MAX_COLS - 2;
  localparam int unsigned STAGE_BANKS = 4;
  localparam int unsigned SLOT_BANKS = 2;
  localparam int unsigned MAX_PIECES = 3;
  localparam int unsigned ROWS_MAX = 8;
  localparam int unsigned ROW_W = 3;
  localparam int unsigned SEG_CNT_W = 6;
  localparam int unsigned LANE_W = 9;
  localparam int unsigned POS_W = 15;
  localparam int unsigned PAGE_W = CB_PAGE_W;
  localparam int unsigned GEAR_SLOTS = 128;
  localparam int unsigned GEAR_W = 7;

  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [LANE_W-1:0] lane;
    logic [WORD_W-1:0] word;
  } gdr_rr_cursor_t;

  // job context carried from setup through phase A, phase B and write-back
  typedef struct packed {
    gdr_jid_t                jid;
    gdr_bg_e                 bg;
    logic [ZC_W-1:0]         zc;
    logic [ILS_W-1:0]        ils;
    logic [3:0]              qm;
    logic [E_W-1:0]          e;
    logic [E_W-1:0]          symbols;
    logic [NCB_W-1:0]        ncb;
    logic [ITER_W-1:0]       iter_limit;
    logic                    et_en;
    logic [ENGINE_W-1:0]     engine;
    logic [BANK_W-1:0]       bank;
    logic [OUT_SLOT_W-1:0]   out_slot;
    gdr_harq_act_e           harq_act;
    logic [NB_W-1:0]         nb;
    logic [COL_W-1:0]        kb;
    logic                    has_filler;
    logic [COL_W-1:0]        fill_col;
    logic [LANE_W-1:0]       fill_lane;
    logic [COL_W-1:0]        ncb_col;
    logic [LANE_W-1:0]       ncb_lane;
    logic [WORD_W-1:0]       kb_word;
    logic [MAX_CB_PAGES-1:0] touched;
    logic [COL_W-1:0]        cols;
    logic [COL_W-1:0]        info_cols;
  } gdr_rr_job_t;

  typedef gdr_rr_cursor_t [ROWS_MAX-1:0] gdr_rr_rows_t;

  // geometry the prefetch converter needs
  typedef struct packed {
    gdr_jid_t          jid;
    logic [ZC_W-1:0]   zc;
    logic [NB_W-1:0]   nb;
    logic [NCB_W-1:0]  ncb;
    logic [COL_W-1:0]  ncb_col;
    logic [LANE_W-1:0] ncb_lane;
  } gdr_rr_pf_geom_t;

  // first word of column col: (col - 2) * nb, nb at most 6
  function automatic logic [WORD_W-1:0] gdr_rr_col_word(input logic [COL_W-1:0] col,
                                                        input logic [NB_W-1:0] nb);
    logic [WORD_W-1:0] base;
    logic [WORD_W-1:0] word;
    base = WORD_W'(col) - WORD_W'(2);
    unique case (nb)
      3'd2: word = base << 1;
      3'd3: word = (base << 1) + base;
      3'd4: word = base << 2;
      3'd5: word = (base << 2) + base;
      3'd6: word = (base << 2) + (base << 1);
      default: word = base;
    endcase
    return word;
  endfunction

  // page holding a circular-buffer position
  function automatic logic [PAGE_W-1:0] gdr_rr_page(input logic [POS_W-1:0] pos);
    logic [PAGE_W-1:0] page;
    page = '0;
    for (int unsigned p = 1; p < MAX_CB_PAGES; p++) begin
      if (32'(pos) >= p * HARQ_PAGE_LLRS) begin
        page = PAGE_W'(p);
      end
    end
    return page;
  endfunction

endpackage
