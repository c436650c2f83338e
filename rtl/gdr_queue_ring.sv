`include "gdr_assert.svh"

module gdr_queue_ring
  import gdr_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // register window
    input  logic                  win_req_valid_i,
    output logic                  win_req_ready_o,
    input  logic                  win_req_write_i,
    input  logic [REG_ADDR_W-1:0] win_req_addr_i,
    input  logic [REG_DATA_W-1:0] win_req_wdata_i,
    output logic                  win_rsp_valid_o,
    output logic [REG_DATA_W-1:0] win_rsp_rdata_o,

    // descriptor reads for the fetch
    input  logic               rd_valid_i,
    output logic               rd_ready_o,
    input  logic [QUEUE_W-1:0] rd_queue_i,
    input  logic [ SLOT_W-1:0] rd_slot_i,
    output logic [ DESC_W-1:0] rd_data_o,

    // completion writes
    input logic               cpl_wr_valid_i,
    input logic [QUEUE_W-1:0] cpl_wr_queue_i,
    input logic [ SLOT_W-1:0] cpl_wr_slot_i,
    input logic [ SLOT_W-1:0] cpl_wr_desc_slot_i,
    input logic [  CPL_W-1:0] cpl_wr_data_i,

    // posted slots
    input  logic                  doorbell_valid_i,
    input  logic [   QUEUE_W-1:0] doorbell_queue_i,
    input  logic [          15:0] doorbell_from_i,
    input  logic [          15:0] doorbell_to_i,
    input  logic [NUM_QUEUES-1:0] flushing_i,
    input  logic [   QUEUE_W-1:0] lookup_queue_i,
    input  logic [    SLOT_W-1:0] lookup_slot_i,
    output logic                  lookup_posted_o,
    output logic [     GEN_W-1:0] lookup_gen_o
);

  localparam int unsigned DESC_WORDS = 12;
  localparam int unsigned ENTRY_W = QUEUE_W + SLOT_W;
  localparam int unsigned GEN_WORD = 7;

  typedef enum logic [1:0] {
    WIN_NONE = 2'd0,
    WIN_DESC = 2'd1,
    WIN_CPL  = 2'd2
  } win_kind_e;

  logic                                       win_accept;
  logic                                       win_take;
  logic                                       req_valid_q;
  logic                                       req_write_q;
  logic      [REG_ADDR_W-1:0]                 req_addr_q;
  logic      [REG_DATA_W-1:0]                 req_wdata_q;
  logic                                       win_desc;
  logic                                       win_cpl;
  logic      [   QUEUE_W-1:0]                 win_queue;
  logic      [    SLOT_W-1:0]                 win_slot;
  logic      [           3:0]                 win_word;
  logic                                       win_pending_q;
  win_kind_e                                  win_kind_q;
  logic      [           3:0]                 win_word_q;
  logic                                       win_desc_read;

  logic      [DESC_WORDS-1:0]                 word_rd_en;
  logic      [   ENTRY_W-1:0]                 word_rd_addr;
  logic      [          31:0]                 word_rd_data  [DESC_WORDS];
  logic      [DESC_WORDS-1:0]                 word_wr_en;
  logic      [     CPL_W-1:0]                 cpl_rd_data;

  logic      [NUM_QUEUES-1:0][RING_SLOTS-1:0] posted_q;
  logic      [     GEN_W-1:0]                 gen_q         [NUM_QUEUES] [RING_SLOTS];
  logic      [RING_SLOTS-1:0]                 doorbell_mask;

  // window decode
  // The window request is registered at the port and served in the next cycle, because
  // its address reaches the word RAMs of every queue and could not cross the unit in the
  // cycle of its arrival.
  assign win_req_ready_o = !req_valid_q && !win_pending_q;
  assign win_take = win_req_valid_i && win_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= win_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (win_take) begin
      req_write_q <= win_req_write_i;
      req_addr_q  <= win_req_addr_i;
      req_wdata_q <= win_req_wdata_i;
    end
  end

  assign win_desc = (req_addr_q[17:16] == 2'b01);
  assign win_cpl = (req_addr_q[17:16] == 2'b10);
  assign win_queue = win_desc ? req_addr_q[14:11] : req_addr_q[12:9];
  assign win_slot = win_desc ? req_addr_q[10:6] : req_addr_q[8:4];
  assign win_word = win_desc ? req_addr_q[5:2] : {2'b00, req_addr_q[3:2]};
  assign win_accept = req_valid_q;
  assign win_desc_read = win_accept && !req_write_q && win_desc;

  // the window takes the read port first; a fetch waits one cycle
  assign rd_ready_o = !win_desc_read;

  always_comb begin
    word_rd_en   = '0;
    word_rd_addr = {rd_queue_i, rd_slot_i};
    if (win_desc_read) begin
      word_rd_addr = {win_queue, win_slot};
      for (int w = 0; w < DESC_WORDS; w++) begin
        word_rd_en[w] = (32'(win_word) == w);
      end
    end else if (rd_valid_i) begin
      word_rd_en = '1;
    end
  end

  always_comb begin
    word_wr_en = '0;
    if (win_accept && req_write_q && win_desc) begin
      for (int w = 0; w < DESC_WORDS; w++) begin
        word_wr_en[w] = (32'(win_word) == w);
      end
    end
  end

  // descriptor words, one RAM per word so a window write needs no mask
  for (genvar w = 0; w < DESC_WORDS; w++) begin : g_word
    gdr_ram_1r1w #(
        .WIDTH(32),
        .DEPTH(NUM_QUEUES * RING_SLOTS)
    ) u_word (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .rd_en_i  (word_rd_en[w]),
        .rd_addr_i(word_rd_addr),
        .rd_data_o(word_rd_data[w]),
        .wr_en_i  (word_wr_en[w]),
        .wr_addr_i({win_queue, win_slot}),
        .wr_data_i(req_wdata_q)
    );
  end

  always_comb begin
    rd_data_o = '0;
    for (int w = 0; w < DESC_WORDS; w++) begin
      rd_data_o[w*32+:32] = word_rd_data[w];
    end
  end

  // completion entries
  gdr_ram_1r1w #(
      .WIDTH(CPL_W),
      .DEPTH(NUM_QUEUES * RING_SLOTS)
  ) u_cpl (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (win_accept && !req_write_q && win_cpl),
      .rd_addr_i({win_queue, win_slot}),
      .rd_data_o(cpl_rd_data),
      .wr_en_i  (cpl_wr_valid_i),
      .wr_addr_i({cpl_wr_queue_i, cpl_wr_slot_i}),
      .wr_data_i(cpl_wr_data_i)
  );

  // window response one cycle after the access, two after the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_pending_q <= 1'b0;
      win_kind_q <= WIN_NONE;
      win_word_q <= '0;
    end else begin
      win_pending_q <= win_accept;
      if (win_accept) begin
        win_word_q <= win_word;
        if (req_write_q) begin
          win_kind_q <= WIN_NONE;
        end else begin
          win_kind_q <= win_desc ? WIN_DESC : WIN_CPL;
        end
      end
    end
  end

  assign win_rsp_valid_o = win_pending_q;

  always_comb begin
    win_rsp_rdata_o = '0;
    unique case (win_kind_q)
      WIN_DESC: begin
        for (int w = 0; w < DESC_WORDS; w++) begin
          if (32'(win_word_q) == w) begin
            win_rsp_rdata_o = word_rd_data[w];
          end
        end
      end
      WIN_CPL: win_rsp_rdata_o = cpl_rd_data[win_word_q[1:0]*32+:32];
      default: win_rsp_rdata_o = '0;
    endcase
  end

  // generation shadow of descriptor word 7
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        for (int s = 0; s < RING_SLOTS; s++) begin
          gen_q[q][s] <= '0;
        end
      end
    end else if (win_accept && req_write_q && win_desc && (win_word == 4'(GEN_WORD))) begin
      gen_q[win_queue][win_slot] <= req_wdata_q[GEN_W-1:0];
    end
  end

  // slots a doorbell posts, at most one ring
  always_comb begin
    logic [15:0] count;
    logic [RING_SLOTS-1:0] run;
    // only the upper half of the rotated run is the mask, so the lower half is left unread
    /* verilator lint_off UNUSEDSIGNAL */
    logic [2*RING_SLOTS-1:0] doubled;
    /* verilator lint_on UNUSEDSIGNAL */
    count = doorbell_to_i - doorbell_from_i;
    run = (count >= 16'(RING_SLOTS)) ? '1 : ((RING_SLOTS)'(1) << count[SLOT_W-1:0]) - 1'b1;
    doubled = {run, run} << doorbell_from_i[SLOT_W-1:0];
    doorbell_mask = doubled[2*RING_SLOTS-1:RING_SLOTS];
  end

  // address bits below a word and the gap between the windows are not decoded
  logic unused_addr;
  assign unused_addr = ^{req_addr_q[15], req_addr_q[1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [RING_SLOTS-1:0] next;
        next = posted_q[q];
        if (cpl_wr_valid_i && (cpl_wr_queue_i == QUEUE_W'(q))) begin
          next[cpl_wr_desc_slot_i] = 1'b0;
        end
        if (doorbell_valid_i && (doorbell_queue_i == QUEUE_W'(q))) begin
          next = next | doorbell_mask;
        end
        if (flushing_i[q]) begin
          next = '0;
        end
        posted_q[q] <= next;
      end
    end
  end

  assign lookup_posted_o = posted_q[lookup_queue_i][lookup_slot_i];
  assign lookup_gen_o = gen_q[lookup_queue_i][lookup_slot_i];

  `GDR_ASSERT(win_one_pending, win_pending_q |-> !win_accept)
  `GDR_ASSERT(win_one_request, req_valid_q |-> !win_take)
  `GDR_ASSERT(win_decoded, win_accept |-> (win_desc || win_cpl))
  `GDR_ASSERT(cpl_window_read_only, win_accept && win_cpl |-> !req_write_q)
  `GDR_ASSERT_KNOWN(rd_ready_known, rd_ready_o)
  `GDR_ASSERT_KNOWN(win_rsp_known, win_rsp_valid_o)
  `GDR_COVER(fetch_waits_for_window, rd_valid_i && !rd_ready_o)

endmodule
