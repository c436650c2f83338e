`include "gdr_assert.svh"

module gdr_harq_axi
  import gdr_pkg::*;
(
    input logic              clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [ADDR_W-1:0] harq_base_i,

    input  logic          rd_req_valid_i,
    output logic          rd_req_ready_o,
    input  gdr_hm_req_t   rd_req_i,
    output logic          rd_data_valid_o,
    input  logic          rd_data_ready_i,
    output gdr_hm_rdata_t rd_data_o,

    input  logic          wr_valid_i,
    output logic          wr_ready_o,
    input  gdr_hm_wdata_t wr_i,
    output logic          wr_ack_valid_o,
    output logic          wr_ack_error_o,

    output logic [AXI_ID_W-1:0] axi_awid_o,
    output logic [  ADDR_W-1:0] axi_awaddr_o,
    output logic [         7:0] axi_awlen_o,
    output logic [         2:0] axi_awsize_o,
    output logic [         1:0] axi_awburst_o,
    output logic                axi_awlock_o,
    output logic [         3:0] axi_awcache_o,
    output logic [         2:0] axi_awprot_o,
    output logic [         3:0] axi_awqos_o,
    output logic                axi_awvalid_o,
    input  logic                axi_awready_i,
    output logic [  DATA_W-1:0] axi_wdata_o,
    output logic [  STRB_W-1:0] axi_wstrb_o,
    output logic                axi_wlast_o,
    output logic                axi_wvalid_o,
    input  logic                axi_wready_i,
    input  logic [AXI_ID_W-1:0] axi_bid_i,
    input  logic [         1:0] axi_bresp_i,
    input  logic                axi_bvalid_i,
    output logic                axi_bready_o,
    output logic [AXI_ID_W-1:0] axi_arid_o,
    output logic [  ADDR_W-1:0] axi_araddr_o,
    output logic [         7:0] axi_arlen_o,
    output logic [         2:0] axi_arsize_o,
    output logic [         1:0] axi_arburst_o,
    output logic                axi_arlock_o,
    output logic [         3:0] axi_arcache_o,
    output logic [         2:0] axi_arprot_o,
    output logic [         3:0] axi_arqos_o,
    output logic                axi_arvalid_o,
    input  logic                axi_arready_i,
    input  logic [AXI_ID_W-1:0] axi_rid_i,
    input  logic [  DATA_W-1:0] axi_rdata_i,
    input  logic [         1:0] axi_rresp_i,
    input  logic                axi_rlast_i,
    input  logic                axi_rvalid_i,
    output logic                axi_rready_o
);

  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam int unsigned BOUNDARY = 4096;
  localparam int unsigned OFFSET_W = $clog2(BOUNDARY);
  localparam int unsigned LEN_W = 8;
  localparam int unsigned PAGE_W = ADDR_W - OFFSET_W;
  localparam int unsigned LOW_W = HARQ_ADDR_W + 1 + BEAT_SHIFT;
  localparam int unsigned HIGH_W = ADDR_W - LOW_W;
  localparam int unsigned OUTST_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned INFO_DEPTH = 2 * AXI_OUTSTANDING;
  localparam int unsigned AW_DEPTH = 2;
  localparam int unsigned W_DEPTH = 4;
  localparam logic [AXI_ID_W-1:0] HARQ_ID = '0;
  localparam logic [2:0] SIZE_32B = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NONE = 4'b0000;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0]  len;
  } addr_beat_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
  } w_beat_t;

  // beats from addr up to the next 4 KiB boundary, capped at one burst
  function automatic logic [LEN_W-1:0] burst_room(input logic [OFFSET_W-1:0] offset);
    logic [OFFSET_W:0] room;
    room = (OFFSET_W + 1)'(BOUNDARY) - (OFFSET_W + 1)'(offset);
    room = room >> BEAT_SHIFT;
    return (room > (OFFSET_W + 1)'(AXI_MAX_BURST)) ? LEN_W'(AXI_MAX_BURST) : LEN_W'(room);
  endfunction

  // byte address of a word: the low part is added, the high part picks the base or its successor
  function automatic logic [ADDR_W-1:0] byte_addr(
      input logic [HARQ_ADDR_W:0] word, input logic [LOW_W-1:0] base_low,
      input logic [HIGH_W-1:0] base_high, input logic [HIGH_W-1:0] base_high_step);
    logic [LOW_W:0] low;
    low = (LOW_W + 1)'(base_low) + ((LOW_W + 1)'(word) << BEAT_SHIFT);
    return {low[LOW_W] ? base_high_step : base_high, low[LOW_W-1:0]};
  endfunction

  logic open_q;

  // base copies
  logic [LOW_W-1:0] base_low_q;
  logic [HIGH_W-1:0] base_high_q;
  logic [HIGH_W-1:0] base_high_step_q;

  // read side
  logic req_valid_q;
  gdr_hm_req_t req_q;
  logic [ADDR_W-1:0] req_byte;
  logic [PAGE_W-1:0] req_page_next;
  logic req_load;
  logic rd_active_q;
  logic [PAGE_W-1:0] rd_page_q;
  logic [PAGE_W-1:0] rd_page_next_q;
  logic [OFFSET_W-1:0] rd_offset_q;
  logic [OFFSET_W:0] rd_offset_next;
  logic [6:0] rd_left_q;
  logic ar_valid_q;
  addr_beat_t ar_q;
  logic [OUTST_W-1:0] rd_outstanding_q;
  logic [LEN_W-1:0] rd_room;
  logic [LEN_W-1:0] rd_len;
  logic ar_load;
  logic ar_fire;
  logic r_fire;
  logic rinfo_ready;
  logic rinfo_valid;
  logic rinfo_last;
  logic rinfo_in;

  // write side
  logic skid_valid_q;
  gdr_hm_wdata_t skid_q;
  logic stage_valid;
  gdr_hm_wdata_t stage;
  logic a_load;
  logic a_valid_q;
  logic [HARQ_ADDR_W-1:0] a_addr_q;
  logic [OFFSET_W-1:0] a_offset_q;
  logic [5:0] a_word_q;
  logic [DATA_W-1:0] a_data_q;
  logic a_last_q;
  logic in_burst_q;
  logic [LEN_W-1:0] beats_left_q;
  logic [OUTST_W-1:0] wr_outstanding_q;
  logic [OUTST_W:0] aw_ahead_q;
  logic b_error_q;
  logic ack_q;
  logic ack_error_q;
  logic [LEN_W-1:0] wr_len;
  logic [LEN_W-1:0] beats_now;
  logic w_end;
  logic b_take;
  logic aw_push_ready;
  logic aw_pop_valid;
  addr_beat_t aw_head;
  logic w_push_ready;
  logic w_pop_valid;
  w_beat_t w_head;
  addr_beat_t aw_in;
  w_beat_t w_in;
  logic binfo_ready;
  logic binfo_valid;
  logic binfo_page_last;
  logic aw_fire;
  logic w_fire;
  logic w_last_fire;
  logic b_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // The base comes from the register block, so it is copied here with the successor of its
  // high part, and no address add starts in another unit. A new base applies a cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_low_q <= '0;
      base_high_q <= '0;
      base_high_step_q <= HIGH_W'(1);
    end else begin
      base_low_q <= harq_base_i[LOW_W-1:0];
      base_high_q <= harq_base_i[ADDR_W-1:LOW_W];
      base_high_step_q <= harq_base_i[ADDR_W-1:LOW_W] + 1'b1;
    end
  end

  // read requests are registered before their byte address is formed
  assign rd_req_ready_o = open_q && !req_valid_q;
  // the next request is loaded with the last burst of the one before
  assign req_load = req_valid_q && (!rd_active_q || (ar_load && rinfo_in));
  assign req_byte = byte_addr(
      (HARQ_ADDR_W + 1)'(req_q.addr), base_low_q, base_high_q, base_high_step_q
  );
  assign req_page_next = PAGE_W'(byte_addr(
      (HARQ_ADDR_W + 1)'(req_q.addr) + (HARQ_ADDR_W + 1)'(BOUNDARY >> BEAT_SHIFT),
      base_low_q,
      base_high_q,
      base_high_step_q
  ) >> OFFSET_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      if (rd_req_valid_i && rd_req_ready_o) begin
        req_valid_q <= 1'b1;
        req_q <= rd_req_i;
      end else if (req_load) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // read bursts
  // A burst never crosses 4 KiB, so only the offset is added and the page steps to its
  // successor, which is formed when the request is loaded. A request crosses at most one
  // boundary, so the successor is taken at most once and is never stepped itself.
  assign rd_room = burst_room(rd_offset_q);
  assign rd_len = (LEN_W'(rd_left_q) < rd_room) ? LEN_W'(rd_left_q) : rd_room;
  assign rd_offset_next = (OFFSET_W + 1)'(rd_offset_q) + ((OFFSET_W + 1)'(rd_len) << BEAT_SHIFT);
  assign ar_load = rd_active_q && (!ar_valid_q || axi_arready_i) && rinfo_ready
                && (32'(rd_outstanding_q) < AXI_OUTSTANDING);
  assign ar_fire = ar_valid_q && axi_arready_i;
  assign r_fire = axi_rvalid_i && axi_rready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q <= 1'b0;
      rd_page_q <= '0;
      rd_page_next_q <= '0;
      rd_offset_q <= '0;
      rd_left_q <= '0;
      ar_valid_q <= 1'b0;
      ar_q <= '0;
      rd_outstanding_q <= '0;
    end else begin
      if (req_load) begin
        rd_page_next_q <= req_page_next;
        rd_active_q <= (req_q.words != '0);
        rd_page_q <= req_byte[ADDR_W-1:OFFSET_W];
        rd_offset_q <= req_byte[OFFSET_W-1:0];
        rd_left_q <= req_q.words;
      end else if (ar_load) begin
        if (rd_offset_next[OFFSET_W]) begin
          rd_page_q <= rd_page_next_q;
        end
        rd_offset_q <= rd_offset_next[OFFSET_W-1:0];
        rd_left_q   <= rd_left_q - 7'(rd_len);
        rd_active_q <= (7'(rd_len) != rd_left_q);
      end

      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_q <= '{addr: {rd_page_q, rd_offset_q}, len: rd_len - 1'b1};
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end

      if (ar_load && !(r_fire && axi_rlast_i)) begin
        rd_outstanding_q <= rd_outstanding_q + 1'b1;
      end else if (!ar_load && r_fire && axi_rlast_i) begin
        rd_outstanding_q <= rd_outstanding_q - 1'b1;
      end
    end
  end

  // per burst: does it end its request
  assign rinfo_in = (7'(rd_len) == rd_left_q);

  gdr_fifo #(
      .WIDTH(1),
      .DEPTH(INFO_DEPTH)
  ) u_rinfo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(ar_load),
      .push_ready_o(rinfo_ready),
      .push_data_i (rinfo_in),
      .pop_valid_o (rinfo_valid),
      .pop_ready_i (r_fire && axi_rlast_i),
      .pop_data_o  (rinfo_last),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign axi_arid_o = HARQ_ID;
  assign axi_araddr_o = ar_q.addr;
  assign axi_arlen_o = ar_q.len;
  assign axi_arsize_o = SIZE_32B;
  assign axi_arburst_o = BURST_INCR;
  assign axi_arlock_o = 1'b0;
  assign axi_arcache_o = CACHE_NONE;
  assign axi_arprot_o = '0;
  assign axi_arqos_o = '0;
  assign axi_arvalid_o = ar_valid_q;

  // one id, so data returns in request order
  assign axi_rready_o = open_q && rd_data_ready_i;
  assign rd_data_valid_o = axi_rvalid_i;
  assign rd_data_o = '{
          data: axi_rdata_i,
          last: axi_rlast_i && rinfo_last,
          error: axi_rresp_i[1]
      };

  // The write ready comes from a register, so the burst split below never reaches back into
  // the manager. A beat that arrives while the beat stage is held waits in the skid register.
  assign wr_ready_o = open_q && !skid_valid_q;
  assign a_load = !a_valid_q || b_take;
  assign stage_valid = skid_valid_q || (wr_valid_i && wr_ready_o);
  assign stage = skid_valid_q ? skid_q : wr_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      a_valid_q <= 1'b0;
    end else begin
      if (a_load) begin
        a_valid_q <= stage_valid;
        skid_valid_q <= 1'b0;
      end else if (wr_valid_i && wr_ready_o) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // write beats keep only the offset in the 4 KiB block, and the full address
  // is added from registers as the burst enters the address queue
  always_ff @(posedge clk_i) begin
    if (wr_valid_i && wr_ready_o && !a_load) begin
      skid_q <= wr_i;
    end
    if (a_load && stage_valid) begin
      a_addr_q   <= stage.addr;
      a_offset_q <= base_low_q[OFFSET_W-1:0] + (OFFSET_W'(stage.addr) << BEAT_SHIFT);
      a_word_q   <= stage.addr[5:0];
      a_data_q   <= stage.data;
      a_last_q   <= stage.last;
    end
  end

  // a burst runs to the page end, a 4 KiB boundary or 32 beats, whichever comes first
  always_comb begin
    wr_len = burst_room(a_offset_q);
    if (LEN_W'(7'd64 - 7'(a_word_q)) < wr_len) begin
      wr_len = LEN_W'(7'd64 - 7'(a_word_q));
    end
  end

  assign beats_now = in_burst_q ? beats_left_q : wr_len;
  assign w_end = (beats_now == LEN_W'(1));
  assign aw_in = '{
          addr: byte_addr((HARQ_ADDR_W + 1)'(a_addr_q), base_low_q, base_high_q, base_high_step_q),
          len: wr_len - 1'b1
      };
  assign w_in = '{data: a_data_q, last: w_end};
  assign b_take = a_valid_q && w_push_ready && (in_burst_q || aw_push_ready)
               && (!w_end || binfo_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst_q   <= 1'b0;
      beats_left_q <= '0;
    end else if (b_take) begin
      in_burst_q   <= !w_end;
      beats_left_q <= beats_now - 1'b1;
    end
  end

  gdr_fifo #(
      .WIDTH($bits(addr_beat_t)),
      .DEPTH(AW_DEPTH)
  ) u_aw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_take && !in_burst_q),
      .push_ready_o(aw_push_ready),
      .push_data_i (aw_in),
      .pop_valid_o (aw_pop_valid),
      .pop_ready_i (aw_fire),
      .pop_data_o  (aw_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gdr_fifo #(
      .WIDTH($bits(w_beat_t)),
      .DEPTH(W_DEPTH)
  ) u_w (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_take),
      .push_ready_o(w_push_ready),
      .push_data_i (w_in),
      .pop_valid_o (w_pop_valid),
      .pop_ready_i (w_fire),
      .pop_data_o  (w_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // per burst: does its response complete a page
  gdr_fifo #(
      .WIDTH(1),
      .DEPTH(INFO_DEPTH)
  ) u_binfo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_take && w_end),
      .push_ready_o(binfo_ready),
      .push_data_i (a_last_q),
      .pop_valid_o (binfo_valid),
      .pop_ready_i (b_fire),
      .pop_data_o  (binfo_page_last),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // w data only for a burst whose address was already accepted
  assign axi_awvalid_o = aw_pop_valid && (32'(wr_outstanding_q) < AXI_OUTSTANDING);
  assign aw_fire = axi_awvalid_o && axi_awready_i;
  assign axi_wvalid_o = w_pop_valid && (aw_ahead_q != '0);
  assign w_fire = axi_wvalid_o && axi_wready_i;
  assign w_last_fire = w_fire && w_head.last;
  assign axi_bready_o = open_q;
  assign b_fire = axi_bvalid_i && axi_bready_o;

  assign axi_awid_o = HARQ_ID;
  assign axi_awaddr_o = aw_head.addr;
  assign axi_awlen_o = aw_head.len;
  assign axi_awsize_o = SIZE_32B;
  assign axi_awburst_o = BURST_INCR;
  assign axi_awlock_o = 1'b0;
  assign axi_awcache_o = CACHE_NONE;
  assign axi_awprot_o = '0;
  assign axi_awqos_o = '0;
  assign axi_wdata_o = w_head.data;
  assign axi_wstrb_o = '1;
  assign axi_wlast_o = w_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_outstanding_q <= '0;
      aw_ahead_q <= '0;
      b_error_q <= 1'b0;
      ack_q <= 1'b0;
      ack_error_q <= 1'b0;
    end else begin
      if (aw_fire && !b_fire) begin
        wr_outstanding_q <= wr_outstanding_q + 1'b1;
      end else if (b_fire && !aw_fire) begin
        wr_outstanding_q <= wr_outstanding_q - 1'b1;
      end

      if (aw_fire && !w_last_fire) begin
        aw_ahead_q <= aw_ahead_q + 1'b1;
      end else if (w_last_fire && !aw_fire) begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end

      // one acknowledgement per page, errors gathered over its bursts
      ack_q <= b_fire && binfo_page_last;
      if (b_fire) begin
        ack_error_q <= b_error_q || axi_bresp_i[1];
        b_error_q   <= !binfo_page_last && (b_error_q || axi_bresp_i[1]);
      end
    end
  end

  assign wr_ack_valid_o = ack_q;
  assign wr_ack_error_o = ack_error_q;

  `GDR_ASSERT_HOLD(ar_hold, axi_arvalid_o, axi_arready_i, {axi_araddr_o, axi_arlen_o})
  `GDR_ASSERT_HOLD(aw_hold, axi_awvalid_o, axi_awready_i, {axi_awaddr_o, axi_awlen_o})
  `GDR_ASSERT_HOLD(w_hold, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wlast_o})
  `GDR_ASSERT(
      ar_in_boundary,
      axi_arvalid_o |-> (32'(axi_araddr_o[OFFSET_W-1:0]) + ((32'(axi_arlen_o) + 1) << BEAT_SHIFT) <= BOUNDARY))
  `GDR_ASSERT(
      aw_in_boundary,
      axi_awvalid_o |-> (32'(axi_awaddr_o[OFFSET_W-1:0]) + ((32'(axi_awlen_o) + 1) << BEAT_SHIFT) <= BOUNDARY))
  `GDR_ASSERT(ar_short, axi_arvalid_o |-> (32'(axi_arlen_o) < AXI_MAX_BURST))
  `GDR_ASSERT(aw_short, axi_awvalid_o |-> (32'(axi_awlen_o) < AXI_MAX_BURST))
  `GDR_ASSERT(r_expected, axi_rvalid_i |-> rinfo_valid)
  `GDR_ASSERT(b_expected, axi_bvalid_i |-> binfo_valid)
  // exclusive access is never requested, so an EXOKAY response is a slave fault
  `GDR_ASSERT(r_not_exokay, axi_rvalid_i |-> (axi_rresp_i != 2'b01))
  `GDR_ASSERT(b_not_exokay, axi_bvalid_i |-> (axi_bresp_i != 2'b01))
  `GDR_ASSERT(r_id, axi_rvalid_i |-> (axi_rid_i == HARQ_ID))
  `GDR_ASSERT(b_id, axi_bvalid_i |-> (axi_bid_i == HARQ_ID))
  `GDR_ASSERT(rd_page_next_settled,
              (ar_load && rd_offset_next[OFFSET_W]) |-> (rd_page_next_q == rd_page_q + 1'b1))
  `GDR_ASSERT(rd_offset_in_block, ar_load |-> (32'(rd_offset_next) <= BOUNDARY))
  `GDR_ASSERT(page_ends_burst, (b_take && a_last_q) |-> w_end)
  `GDR_ASSERT(skid_only_when_held, (wr_valid_i && wr_ready_o && !a_load) |-> a_valid_q)
  `GDR_ASSERT(base_aligned, harq_base_i[BEAT_SHIFT-1:0] == '0)
  `GDR_ASSERT(base_step_settled, base_high_step_q == base_high_q + 1'b1)
  `GDR_ASSERT_KNOWN(arvalid_known, axi_arvalid_o)
  `GDR_ASSERT_KNOWN(awvalid_known, axi_awvalid_o)
  `GDR_ASSERT_KNOWN(wvalid_known, axi_wvalid_o)

endmodule
