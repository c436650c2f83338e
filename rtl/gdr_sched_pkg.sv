package gdr_sched_pkg;

  import gdr_pkg::*;

  localparam int unsigned DEFICIT_W = 32;
  localparam int unsigned CORRECTION_W = CYCLE_W + 1;
  localparam int unsigned QUEUE_JOBS_W = SLOT_W + 1;
  localparam int unsigned LA_PAGES_W = POOL_PAGE_W + 1;
  localparam int unsigned JOB_PAGES_W = 7;

  // estimates are scaled down by at most 2^7 from a queue's last finished decode
  localparam int unsigned SCALE_W = 3;
  localparam int unsigned MSB_W = 5;

  // fraction bits of the logarithms that order the queues by deficit per credit
  localparam int unsigned LOG_FRAC_W = 4;

  typedef enum logic [2:0] {
    BK_FREE    = 3'd0,
    BK_RESV    = 3'd1,
    BK_LOADED  = 3'd2,
    BK_DECODE  = 3'd3,
    BK_READOUT = 3'd4
  } gdr_bank_state_e;

  typedef enum logic [2:0] {
    SC_SETTLE   = 3'd0,
    SC_PICK     = 3'd1,
    SC_READ_JOB = 3'd6,
    SC_LOAD_JOB = 3'd2,
    SC_HARQ_REQ = 3'd3,
    SC_HARQ_RSP = 3'd4,
    SC_PUSH     = 3'd5
  } gdr_sched_state_e;

  // fields of a queue head that eligibility and charging need
  typedef struct packed {
    gdr_status_e           status;
    logic [E_W-1:0]        e;
    logic [JOB_BEAT_W-1:0] beats;
    logic                  llr_done;
    logic                  llr_error;
    logic [E_W-1:0]        llr_count;
    logic [GEN_W-1:0]      generation;
  } gdr_head_t;

  // llr completion as recorded per job
  typedef struct packed {
    logic           error;
    logic [E_W-1:0] count;
  } gdr_llr_rec_t;

endpackage
