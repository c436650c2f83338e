package gdr_ldpc_pkg;

  // layer slots in flight and their index width
  localparam int unsigned ENG_SLOTS = 8;
  localparam int unsigned ENG_SLOT_W = 3;

  // edge position within a row and row degree
  localparam int unsigned POS_W = 5;
  localparam int unsigned DEG_W = 5;
  localparam int unsigned QBUF_DEPTH = ENG_SLOTS * (1 << POS_W);
  localparam int unsigned QBUF_ADDR_W = ENG_SLOT_W + POS_W;

  // pipeline depths
  localparam int unsigned SHIFTER_STAGES = 2;
  localparam int unsigned ROTATOR_STAGES = 2;
  localparam int unsigned DRAIN_CYCLES = 8;

  // per-lane check message store
  typedef struct packed {
    logic [gdr_pkg::MAG_W-1:0]          mag2;
    logic [gdr_pkg::MAG_W-1:0]          mag1;
    logic [POS_W-1:0]                   idx;
    logic [gdr_pkg::MAX_ROW_DEGREE-1:0] sign;
  } gdr_ldpc_check_t;

  localparam int unsigned CHECK_LANE_W = $bits(gdr_ldpc_check_t);

  // per-lane layer summary, min1 and min2 before the offset
  typedef struct packed {
    logic [gdr_pkg::MAG_W-1:0] min1;
    logic [gdr_pkg::MAG_W-1:0] min2;
    logic [POS_W-1:0]          idx;
    logic                      sign;
  } gdr_ldpc_summary_t;

  // per-lane q buffer entry
  typedef struct packed {
    logic                       hard;
    logic [gdr_pkg::POST_W-1:0] q;
  } gdr_ldpc_qbuf_t;

  localparam int unsigned QBUF_LANE_W = $bits(gdr_ldpc_qbuf_t);

  // edge of the layer schedule, fetcher to scheduler
  typedef struct packed {
    logic [ENG_SLOT_W-1:0]       slot;
    logic [POS_W-1:0]            pos;
    logic                        first;
    logic [gdr_pkg::LAYER_W-1:0] row;
    logic [DEG_W-1:0]            degree;
    logic [gdr_pkg::ITER_W-1:0]  iter;
    logic                        last_layer;
    logic [gdr_pkg::COL_W-1:0]   col;
    logic [gdr_pkg::SHIFT_W-1:0] shift;
  } gdr_ldpc_edge_t;

  // posterior read, carried from issue to the q buffer write
  typedef struct packed {
    logic [ENG_SLOT_W-1:0]       slot;
    logic [POS_W-1:0]            pos;
    logic [gdr_pkg::LAYER_W-1:0] row;
    logic                        first;
    logic                        last;
    logic                        first_iter;
  } gdr_ldpc_read_t;

  // posterior write-back
  typedef struct packed {
    logic [ENG_SLOT_W-1:0]       slot;
    logic [POS_W-1:0]            pos;
    logic [gdr_pkg::COL_W-1:0]   col;
    logic [gdr_pkg::SHIFT_W-1:0] shift;
  } gdr_ldpc_write_t;

  // forwarding source of a posterior read
  typedef enum logic [1:0] {
    FWD_NONE  = 2'd0,
    FWD_WRITE = 2'd1,
    FWD_DELAY = 2'd2
  } gdr_ldpc_fwd_e;

  typedef enum logic [1:0] {
    ENG_IDLE   = 2'd0,
    ENG_DECODE = 2'd1,
    ENG_DRAIN  = 2'd2
  } gdr_ldpc_state_e;

  // finished job waiting for readout
  typedef struct packed {
    logic [gdr_pkg::BANK_W-1:0]     bank;
    logic [gdr_pkg::OUT_SLOT_W-1:0] out_slot;
    logic [gdr_pkg::COL_W-1:0]      info_cols;
    logic [gdr_pkg::ZC_W-1:0]       zc;
  } gdr_ldpc_readout_job_t;

endpackage
