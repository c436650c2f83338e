package gdr_pkg;

  // build limits
  localparam int unsigned NUM_QUEUES = 16;
  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned RING_SLOTS = 32;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned NUM_ENGINES = 2;
  localparam int unsigned ENGINE_W = 1;
  localparam int unsigned BANKS_PER_ENGINE = 3;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned OUT_SLOTS = 32;
  localparam int unsigned OUT_SLOT_W = 5;
  localparam int unsigned HARQ_PROCS = 16;
  localparam int unsigned PROC_W = 4;

  // code geometry
  localparam int unsigned LANES_MAX = 384;
  localparam int unsigned ZC_W = 9;
  localparam int unsigned ILS_W = 3;
  localparam int unsigned MAX_COLS = 68;
  localparam int unsigned COL_W = 7;
  localparam int unsigned MAX_ROWS = 46;
  localparam int unsigned LAYER_W = 6;
  localparam int unsigned MAX_EDGES = 316;
  localparam int unsigned EDGE_W = 9;
  localparam int unsigned MAX_ROW_DEGREE = 19;
  localparam int unsigned SHIFT_W = 9;
  localparam int unsigned BG1_COLS = 68;
  localparam int unsigned BG2_COLS = 52;
  localparam int unsigned BG1_ROWS = 46;
  localparam int unsigned BG2_ROWS = 42;
  localparam int unsigned BG1_KB = 22;
  localparam int unsigned BG2_KB = 10;
  localparam int unsigned CORE_PARITY_COLS = 4;
  localparam int unsigned MAX_INFO_COLS = 22;
  localparam int unsigned K_MAX = 8448;
  localparam int unsigned K_W = 14;
  localparam int unsigned NCB_MAX = 25344;
  localparam int unsigned NCB_W = 15;
  localparam int unsigned E_MAX = 131064;
  localparam int unsigned E_W = 17;
  localparam int unsigned TBS_W = 21;
  localparam int unsigned CB_W = 8;
  localparam int unsigned ITER_W = 5;
  localparam int unsigned ITER_MAX = 31;
  localparam int unsigned CYCLE_W = 20;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned TAG_W = 32;
  localparam int unsigned ADDR_W = 64;

  // fixed point
  localparam int unsigned IN_LLR_W = 8;
  localparam int unsigned LLR_W = 6;
  localparam int signed LLR_MAX = 31;
  localparam int unsigned POST_W = 8;
  localparam int signed POST_MAX = 127;
  localparam int unsigned MAG_W = 5;
  localparam int unsigned MAG_MAX = 31;
  localparam int unsigned MS_OFFSET = 1;
  localparam int unsigned ACC_W = 11;
  localparam int unsigned MAX_REPEATS = 32;

  // llr pool
  localparam int unsigned BEAT_LLRS = 32;
  localparam int unsigned BEAT_W = BEAT_LLRS * LLR_W;
  localparam int unsigned POOL_PAGE_BEATS = 64;
  localparam int unsigned POOL_PAGES = 512;
  localparam int unsigned POOL_PAGE_W = 9;
  localparam int unsigned JOB_BEAT_W = 13;

  // harq storage
  localparam int unsigned HARQ_WORD_LLRS = 42;
  localparam int unsigned HARQ_PAGE_WORDS = 64;
  localparam int unsigned HARQ_PAGE_LLRS = HARQ_WORD_LLRS * HARQ_PAGE_WORDS;
  localparam int unsigned MAX_CB_PAGES = 10;
  localparam int unsigned CB_PAGE_W = 4;
  localparam int unsigned HARQ_PAGE_W = 13;
  localparam int unsigned HARQ_ADDR_W = HARQ_PAGE_W + 6;
  localparam int unsigned IN_HARQ_BANKS = 16;

  // host bus
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_MAX_BURST = 32;
  localparam int unsigned AXI_OUTSTANDING = 16;
  localparam int unsigned BUS_BEATS_W = 13;
  localparam int unsigned REG_ADDR_W = 18;
  localparam int unsigned REG_DATA_W = 32;
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned CPL_W = CPL_BYTES * 8;

  // streams
  localparam int unsigned IN_TUSER_W = 24;
  localparam int unsigned OUT_TUSER_W = 48;

  typedef enum logic [0:0] {
    BG1 = 1'b0,
    BG2 = 1'b1
  } gdr_bg_e;

  typedef enum logic [4:0] {
    ST_OK            = 5'd0,
    ST_ERR_BG        = 5'd1,
    ST_ERR_ZC        = 5'd2,
    ST_ERR_QM        = 5'd3,
    ST_ERR_E         = 5'd4,
    ST_ERR_NCB       = 5'd5,
    ST_ERR_FILLER    = 5'd6,
    ST_ERR_CB_SEQ    = 5'd7,
    ST_ERR_ITER      = 5'd8,
    ST_ERR_HARQ_GEOM = 5'd9,
    ST_ERR_LLR_COUNT = 5'd10,
    ST_ERR_POOL      = 5'd11,
    ST_ERR_DESC_BUS  = 5'd12,
    ST_ERR_LLR_BUS   = 5'd13,
    ST_ERR_OUT_BUS   = 5'd14,
    ST_ERR_HARQ_BUS  = 5'd15,
    ST_FLUSHED       = 5'd16,
    ST_ERR_ADDR      = 5'd17
  } gdr_status_e;

  typedef enum logic [1:0] {
    HARQ_NONE    = 2'd0,
    HARQ_COMBINE = 2'd1,
    HARQ_APPEND  = 2'd2
  } gdr_harq_act_e;

  // job identity: queue and descriptor ring slot (ring index modulo RING_SLOTS)
  typedef struct packed {
    logic [QUEUE_W-1:0] queue;
    logic [SLOT_W-1:0]  slot;
  } gdr_jid_t;

  localparam int unsigned JID_W = QUEUE_W + SLOT_W;

  // descriptor as software writes it, unpacked by gdr_desc_unpack
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    gdr_bg_e           bg;
    logic [ZC_W-1:0]   zc;
    logic [1:0]        rv;
    logic [3:0]        qm;
    logic [E_W-1:0]    e;
    logic [NCB_W-1:0]  ncb;
    logic [K_W-1:0]    filler;
    logic [TBS_W-1:0]  tbs;
    logic [CB_W-1:0]   cb_count;
    logic [CB_W-1:0]   cb_index;
    logic [PROC_W-1:0] harq_proc;
    logic              ndi;
    logic              harq_en;
    logic              et_en;
    logic [ITER_W-1:0] iter_limit;
    logic [GEN_W-1:0]  generation;
    logic [ADDR_W-1:0] llr_addr;
    logic [ADDR_W-1:0] out_addr;
  } gdr_desc_t;

  // parsed job, written by the parser and carried to dispatch
  typedef struct packed {
    gdr_jid_t              jid;
    logic [TAG_W-1:0]      tag;
    gdr_status_e           status;
    gdr_bg_e               bg;
    logic [ZC_W-1:0]       zc;
    logic [ILS_W-1:0]      ils;
    logic [3:0]            qm;
    logic [1:0]            rv;
    logic [E_W-1:0]        e;
    logic [NCB_W-1:0]      ncb;
    logic [NCB_W-1:0]      k0;
    logic [NCB_W-1:0]      filler_start;
    logic [K_W-1:0]        filler;
    logic [K_W-1:0]        kprime;
    logic [COL_W-1:0]      tx_cols;
    logic [CB_PAGE_W-1:0]  cb_pages;
    logic [JOB_BEAT_W-1:0] beats;
    logic [CB_W-1:0]       cb_count;
    logic [CB_W-1:0]       cb_index;
    logic [TBS_W-1:0]      tbs;
    logic                  tb_crc16;
    logic [PROC_W-1:0]     harq_proc;
    logic                  ndi;
    logic                  harq_en;
    logic                  et_en;
    logic [ITER_W-1:0]     iter_limit;
    logic [CYCLE_W-1:0]    estimate;
    logic [CYCLE_W-1:0]    fe_estimate;
    logic [GEN_W-1:0]      generation;
    logic [ADDR_W-1:0]     llr_addr;
    logic [ADDR_W-1:0]     out_addr;
  } gdr_job_t;

  // dispatch record, scheduler to front end and output packer
  typedef struct packed {
    gdr_job_t              job;
    logic [ENGINE_W-1:0]   engine;
    logic [BANK_W-1:0]     bank;
    logic [OUT_SLOT_W-1:0] out_slot;
    gdr_harq_act_e         harq_act;
    logic [COL_W-1:0]      stored_cols;
  } gdr_dispatch_t;

  // engine job, built by the front end when a bank is loaded
  typedef struct packed {
    gdr_jid_t              jid;
    gdr_bg_e               bg;
    logic [ILS_W-1:0]      ils;
    logic [ZC_W-1:0]       zc;
    logic [LAYER_W-1:0]    layers;
    logic [COL_W-1:0]      cols;
    logic [ITER_W-1:0]     iter_limit;
    logic                  et_en;
    logic [COL_W-1:0]      info_cols;
    logic [OUT_SLOT_W-1:0] out_slot;
  } gdr_eng_job_t;

  typedef struct packed {
    gdr_jid_t              jid;
    logic [BANK_W-1:0]     bank;
    logic [OUT_SLOT_W-1:0] out_slot;
    logic [ITER_W-1:0]     iterations;
    logic                  converged;
    logic [CYCLE_W-1:0]    cycles;
  } gdr_eng_done_t;

  // harq reservation at dispatch
  typedef struct packed {
    gdr_jid_t             jid;
    logic [PROC_W-1:0]    proc;
    logic [CB_W-1:0]      cb_index;
    logic                 ndi;
    logic                 harq_en;
    gdr_bg_e              bg;
    logic [ZC_W-1:0]      zc;
    logic [NCB_W-1:0]     ncb;
    logic [CB_PAGE_W-1:0] cb_pages;
  } gdr_harq_req_t;

  typedef struct packed {
    gdr_harq_act_e    act;
    logic             geom_error;
    logic [COL_W-1:0] stored_cols;
  } gdr_harq_rsp_t;

  // prefetch header: the data words of written pages follow in page order
  typedef struct packed {
    gdr_jid_t                jid;
    logic [MAX_CB_PAGES-1:0] written;
  } gdr_harq_pf_hdr_t;

  typedef struct packed {
    gdr_jid_t             jid;
    logic [CB_PAGE_W-1:0] page;
    logic [5:0]           word;
    logic                 empty;
    logic                 last;
    logic [DATA_W-1:0]    data;
  } gdr_harq_wb_t;

  typedef struct packed {
    gdr_jid_t jid;
    logic     error;
    logic     stored;
  } gdr_harq_done_t;

  // end of a transport block, from the output packer
  typedef struct packed {
    gdr_jid_t          jid;
    logic [PROC_W-1:0] proc;
    logic              crc_ok;
  } gdr_harq_tb_t;

  // harq storage back end, word addressed (page * 64 + word)
  typedef struct packed {
    logic [HARQ_ADDR_W-1:0] addr;
    logic [6:0]             words;
  } gdr_hm_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic              error;
  } gdr_hm_rdata_t;

  typedef struct packed {
    logic [HARQ_ADDR_W-1:0] addr;
    logic [DATA_W-1:0]      data;
    logic                   last;
  } gdr_hm_wdata_t;

  // internal read and write requests toward an AXI master
  // a request of any length; the bus engine splits it into legal bursts.
  // llrs is the exact LLR count of an llr fetch and zero for other clients
  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [BUS_BEATS_W-1:0] beats;
    logic [E_W-1:0]         llrs;
    logic [JID_W-1:0]       tag;
  } gdr_bus_req_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic              error;
    logic [JID_W-1:0]  tag;
  } gdr_rd_data_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } gdr_wr_data_t;

  typedef struct packed {
    logic             error;
    logic [JID_W-1:0] tag;
  } gdr_wr_rsp_t;

  // output beat from the packer, written to host memory (LA) or the output stream (IN)
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] keep;
    logic [ADDR_W-1:0] addr;
    gdr_jid_t          jid;
    logic [TAG_W-1:0]  tag;
    gdr_status_e       status;
    logic              cb_crc_ok;
    logic              tb_crc_ok;
    logic              chunk_last;
    logic              tb_last;
  } gdr_out_beat_t;

  // completion record
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    gdr_status_e        status;
    logic               cb_crc_ok;
    logic               tb_crc_ok;
    logic               tb_last;
    logic               harq_stored;
    logic               converged;
    logic [ITER_W-1:0]  iterations;
    logic [QUEUE_W-1:0] queue;
    logic [15:0]        ring_index;
    logic [CYCLE_W-1:0] cycles;
  } gdr_cpl_t;

  // per-queue configuration from the register file
  typedef struct packed {
    logic                 enable;
    logic [7:0]           weight;
    logic [HARQ_PAGE_W:0] harq_quota;
    logic [POOL_PAGE_W:0] pool_share;
    logic [OUT_SLOT_W:0]  slot_limit;
    logic [ITER_W-1:0]    iter_cap;
    logic [4:0]           desc_ring_log2;
    logic [4:0]           cpl_ring_log2;
    logic [ADDR_W-1:0]    desc_base;
    logic [ADDR_W-1:0]    cpl_base;
    logic [7:0]           irq_count;
    logic [15:0]          irq_timer;
  } gdr_queue_cfg_t;

  // per-queue state read back through the register file
  typedef struct packed {
    logic [15:0] desc_pi;
    logic [15:0] desc_ci;
    logic [15:0] cpl_pi;
    logic [15:0] cpl_ci;
    logic        flushing;
    logic        flush_done;
    logic [31:0] completed;
    logic [31:0] errors;
    logic [31:0] harq_not_stored;
    logic [31:0] cycles;
  } gdr_queue_status_t;

  // descriptor word layout in memory (word w is bits 32w+31..32w)
  function automatic gdr_desc_t gdr_desc_unpack(input logic [DESC_W-1:0] raw);
    gdr_desc_t d;
    d.tag        = raw[0*32+:32];
    d.zc         = raw[1*32+0+:ZC_W];
    d.bg         = gdr_bg_e'(raw[1*32+12]);
    d.rv         = raw[1*32+16+:2];
    d.qm         = raw[1*32+24+:4];
    d.e          = raw[2*32+:E_W];
    d.ncb        = raw[3*32+:NCB_W];
    d.filler     = raw[4*32+:K_W];
    d.tbs        = raw[5*32+:TBS_W];
    d.cb_count   = raw[6*32+0+:CB_W];
    d.cb_index   = raw[6*32+8+:CB_W];
    d.harq_proc  = raw[6*32+16+:PROC_W];
    d.ndi        = raw[6*32+20];
    d.harq_en    = raw[6*32+21];
    d.et_en      = raw[6*32+22];
    d.iter_limit = raw[6*32+24+:ITER_W];
    d.generation = raw[7*32+:GEN_W];
    d.llr_addr   = raw[8*32+:64];
    d.out_addr   = raw[10*32+:64];
    return d;
  endfunction

  function automatic logic [CPL_W-1:0] gdr_cpl_pack(input gdr_cpl_t c);
    logic [CPL_W-1:0] raw;
    raw = '0;
    raw[0*32+:32] = c.tag;
    raw[1*32+0+:5] = c.status;
    raw[1*32+8] = c.cb_crc_ok;
    raw[1*32+9] = c.tb_crc_ok;
    raw[1*32+10] = c.tb_last;
    raw[1*32+11] = c.harq_stored;
    raw[1*32+12] = c.converged;
    raw[1*32+16+:ITER_W] = c.iterations;
    raw[1*32+24+:QUEUE_W] = c.queue;
    raw[2*32+:16] = c.ring_index;
    raw[3*32+:CYCLE_W] = c.cycles;
    return raw;
  endfunction

  // input stream tuser fields
  localparam int unsigned IN_TUSER_QUEUE_LSB = 0;
  localparam int unsigned IN_TUSER_SLOT_LSB = 4;
  localparam int unsigned IN_TUSER_GEN_LSB = 9;

  // output stream tuser fields
  localparam int unsigned OUT_TUSER_TAG_LSB = 0;
  localparam int unsigned OUT_TUSER_QUEUE_LSB = 32;
  localparam int unsigned OUT_TUSER_STATUS_LSB = 36;
  localparam int unsigned OUT_TUSER_CB_CRC = 41;
  localparam int unsigned OUT_TUSER_TB_CRC = 42;
  localparam int unsigned OUT_TUSER_CHUNK_LAST = 43;

  // register map, byte addresses
  localparam logic [REG_ADDR_W-1:0] REG_ID = 18'h00000;
  localparam logic [REG_ADDR_W-1:0] REG_CAPS = 18'h00004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 18'h00008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 18'h0000C;
  localparam logic [REG_ADDR_W-1:0] REG_QUANTUM = 18'h00010;
  localparam logic [REG_ADDR_W-1:0] REG_FE_QUANTUM = 18'h00014;
  localparam logic [REG_ADDR_W-1:0] REG_HARQ_BASE_LO = 18'h00018;
  localparam logic [REG_ADDR_W-1:0] REG_HARQ_BASE_HI = 18'h0001C;
  localparam logic [REG_ADDR_W-1:0] REG_HARQ_PAGES = 18'h00020;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 18'h00024;
  localparam logic [REG_ADDR_W-1:0] REG_DROP_COUNT = 18'h00028;
  localparam logic [REG_ADDR_W-1:0] REG_FREE_PAGES = 18'h0002C;
  localparam logic [REG_ADDR_W-1:0] REG_QUEUE_BASE = 18'h00100;
  localparam int unsigned REG_QUEUE_STRIDE = 'h40;
  localparam logic [5:0] REG_Q_CTRL = 6'h00;
  localparam logic [5:0] REG_Q_WEIGHT = 6'h04;
  localparam logic [5:0] REG_Q_HARQ_QUOTA = 6'h08;
  localparam logic [5:0] REG_Q_POOL_SHARE = 6'h0C;
  localparam logic [5:0] REG_Q_SLOT_LIMIT = 6'h10;
  localparam logic [5:0] REG_Q_ITER_CAP = 6'h14;
  localparam logic [5:0] REG_Q_DESC_PI = 6'h18;
  localparam logic [5:0] REG_Q_DESC_CI = 6'h1C;
  localparam logic [5:0] REG_Q_CPL_PI = 6'h20;
  localparam logic [5:0] REG_Q_CPL_CI = 6'h24;
  localparam logic [5:0] REG_Q_RING_CFG = 6'h28;
  localparam logic [5:0] REG_Q_DESC_BASE_LO = 6'h2C;
  localparam logic [5:0] REG_Q_DESC_BASE_HI = 6'h30;
  localparam logic [5:0] REG_Q_CPL_BASE_LO = 6'h34;
  localparam logic [5:0] REG_Q_CPL_BASE_HI = 6'h38;
  localparam logic [5:0] REG_Q_IRQ_CFG = 6'h3C;
  localparam logic [REG_ADDR_W-1:0] REG_STATS_BASE = 18'h00500;
  localparam int unsigned REG_STATS_STRIDE = 'h20;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_BASE = 18'h00800;
  localparam int unsigned REG_ERR_STRIDE = 'h8;
  localparam logic [2:0] REG_E_STATUS = 3'h0;
  localparam logic [2:0] REG_E_IRQ_EN = 3'h4;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_SUMMARY = 18'h00880;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_WINDOW = 18'h10000;

  // error status bits of a queue
  localparam int unsigned ERR_W = 4;
  localparam int unsigned ERR_CPL_WR = 0;
  localparam int unsigned ERR_DESC_RD = 1;
  localparam int unsigned ERR_HARQ = 2;
  localparam int unsigned ERR_POOL_DROP = 3;
  localparam logic [REG_ADDR_W-1:0] REG_CPL_WINDOW = 18'h20000;

endpackage
