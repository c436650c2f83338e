package gdr_pool_pkg;

  import gdr_pkg::*;

  // a chain never holds more pages than the largest job needs (4,096 beats)
  localparam int unsigned CHAIN_MAX_PAGES = 64;
  localparam int unsigned CHAIN_PAGES_W = 7;
  localparam int unsigned PAGE_OFFSET_W = 6;
  localparam int unsigned POOL_USED_W = POOL_PAGE_W + 1;
  // LLRs in a chain's last beat while it is partial
  localparam int unsigned FILL_W = $clog2(BEAT_LLRS);

  typedef enum logic [2:0] {
    CH_FREE    = 3'd0,
    CH_RESV    = 3'd1,
    CH_OPEN    = 3'd2,
    CH_DONE    = 3'd3,
    CH_READ    = 3'd4,
    CH_STALE   = 3'd5,
    CH_ZOMBIE  = 3'd6,
    CH_DISCARD = 3'd7
  } gdr_chain_state_e;

  typedef struct packed {
    logic [GEN_W-1:0]         gen;
    logic [POOL_PAGE_W-1:0]   head;
    logic [POOL_PAGE_W-1:0]   tail;
    logic [CHAIN_PAGES_W-1:0] pages;
    logic [JOB_BEAT_W-1:0]    beats;
    logic [FILL_W-1:0]        fill;
    logic [E_W-1:0]           llrs;
    logic                     overrun;
    logic                     error;
  } gdr_chain_t;

  // pages handed back to the free list in one step
  typedef struct packed {
    logic [POOL_PAGE_W-1:0]   head;
    logic [POOL_PAGE_W-1:0]   tail;
    logic [CHAIN_PAGES_W-1:0] pages;
    logic [QUEUE_W-1:0]       queue_id;
  } gdr_splice_t;

endpackage
