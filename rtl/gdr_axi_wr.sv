`include "gdr_assert.svh"

module gdr_axi_wr
  import gdr_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic          out_valid_i,
    output logic          out_ready_o,
    input  gdr_out_beat_t out_i,
    output logic          out_done_valid_o,
    output logic          out_done_error_o,

    input  logic         cpl_req_valid_i,
    output logic         cpl_req_ready_o,
    input  gdr_bus_req_t cpl_req_i,
    input  logic         cpl_data_valid_i,
    output logic         cpl_data_ready_o,
    input  gdr_wr_data_t cpl_data_i,
    output logic         cpl_rsp_valid_o,
    output gdr_wr_rsp_t  cpl_rsp_o,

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
    output logic                axi_bready_o
);

  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam int unsigned BOUNDARY = 4096;
  localparam int unsigned PAGE_SHIFT = $clog2(BOUNDARY);
  localparam int unsigned PAGE_W = ADDR_W - PAGE_SHIFT;
  localparam int unsigned PAGE_BEATS = BOUNDARY >> BEAT_SHIFT;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_W = $clog2(AXI_MAX_BURST + 1);
  localparam int unsigned OUTST_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned MAX_REQ_BEATS = 4096;
  localparam int unsigned BUF_DEPTH = 2 * AXI_MAX_BURST;
  localparam int unsigned BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned SKID_DEPTH = 3;
  localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned REQ_DEPTH = 2;
  localparam logic [AXI_ID_W-1:0] OUT_ID = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] CPL_ID = AXI_ID_W'(1);
  localparam logic [2:0] SIZE_32B = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef enum logic {
    SRC_OUT = 1'b0,
    SRC_CPL = 1'b1
  } src_e;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
  } w_word_t;

  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [BUS_BEATS_W-1:0] beats;
    logic [JID_W-1:0]       tag;
  } split_req_t;

  typedef struct packed {
    logic [ADDR_W-1:0]  addr;
    logic [BURST_W-1:0] beats;
    logic               chunk_last;
  } out_burst_t;

  typedef struct packed {
    src_e               src;
    logic [BURST_W-1:0] beats;
    logic               req_last;
  } w_order_t;

  typedef struct packed {
    logic             last;
    logic [JID_W-1:0] tag;
  } cpl_info_t;

  typedef struct packed {
    src_e               src;
    logic [ADDR_W-1:0]  addr;
    logic [BURST_W-1:0] beats;
  } aw_beat_t;

  // beats up to the next 4 KiB boundary, capped at one burst
  function automatic logic [BURST_W-1:0] burst_room(input logic [PAGE_BEAT_W-1:0] beat);
    logic [PAGE_BEAT_W:0] room;
    room = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - (PAGE_BEAT_W + 1)'(beat);
    return (room > (PAGE_BEAT_W + 1)'(AXI_MAX_BURST)) ? BURST_W'(AXI_MAX_BURST) : BURST_W'(room);
  endfunction

  logic live_q;

  // output burst gathering
  logic gather_q;
  logic [ADDR_W-1:0] gather_addr_q;
  logic [ADDR_W-1:0] gather_next_q;
  logic [BURST_W-1:0] gather_beats_q;
  logic [BURST_W-1:0] gather_beats_new;
  logic out_gap;
  logic out_take;
  logic beat_ends_burst;
  logic gap_close;
  logic burst_push;
  out_burst_t burst_in;
  logic burst_push_ready;
  logic burst_valid;
  out_burst_t burst_head;

  // output beat buffer
  logic [BUF_PTR_W-1:0] buf_wr_q;
  logic [BUF_PTR_W-1:0] buf_rd_q;
  logic [BUF_CNT_W-1:0] buf_count_q;
  logic buf_read;
  logic buf_pending_q;
  w_word_t buf_rd_data;
  logic [SKID_CNT_W-1:0] skid_count;
  logic skid_valid;
  w_word_t skid_head;
  logic skid_pop;

  // completion split
  logic creq_push_ready;
  logic creq_valid;
  split_req_t creq_in;
  split_req_t creq_head;
  logic creq_load;
  logic cpl_active_q;
  logic [ADDR_W-1:0] cpl_addr_q;
  logic [BUS_BEATS_W-1:0] cpl_left_q;
  logic [JID_W-1:0] cpl_tag_q;
  logic [BURST_W-1:0] cpl_beats;
  logic cpl_final;
  logic [PAGE_BEAT_W:0] cpl_beat_next;
  logic [PAGE_W-1:0] cpl_page_step;
  logic cdata_push_ready;
  logic cdata_valid;
  gdr_wr_data_t cdata_head;
  logic cdata_pop;

  // address channel
  logic out_info_ready;
  logic cpl_info_ready;
  logic order_push_ready;
  logic out_candidate;
  logic cpl_candidate;
  logic issue_slot;
  logic grant_out;
  logic grant_cpl;
  logic issue;
  src_e last_grant_q;
  logic aw_valid_q;
  aw_beat_t aw_q;
  aw_beat_t aw_next;
  w_order_t order_in;
  logic aw_fire;
  logic [OUTST_W-1:0] outstanding_q;
  logic [OUTST_W-1:0] aw_ahead_q;

  // data channel
  logic order_valid;
  w_order_t order_head;
  logic [BURST_W-1:0] w_beat_q;
  logic w_src_valid;
  logic w_fire;
  logic w_last_fire;

  // response channel
  logic b_fire;
  logic b_out;
  logic b_cpl;
  logic out_info_valid;
  logic out_info_chunk_last;
  logic cpl_info_valid;
  cpl_info_t cpl_info_in;
  cpl_info_t cpl_info_head;
  logic out_error_q;
  logic cpl_error_q;
  logic done_valid_q;
  logic done_error_q;
  logic rsp_valid_q;
  gdr_wr_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // output bursts of consecutive beats, closed by chunk_last, 32 beats or a 4 KiB boundary
  assign out_gap = gather_q && (out_i.addr != gather_next_q);
  assign out_ready_o = live_q && !out_gap && burst_push_ready
                    && (buf_count_q != BUF_CNT_W'(BUF_DEPTH));
  assign out_take = out_valid_i && out_ready_o;
  assign gather_beats_new = (gather_q ? gather_beats_q : '0) + 1'b1;
  assign beat_ends_burst = out_i.chunk_last || (gather_beats_new == BURST_W'(AXI_MAX_BURST))
                        || (&out_i.addr[BEAT_SHIFT+:PAGE_BEAT_W]);

  // a beat that does not follow on closes the open burst first and waits a cycle
  assign gap_close = live_q && out_valid_i && out_gap && burst_push_ready;
  assign burst_push = gap_close || (out_take && beat_ends_burst);

  always_comb begin
    if (gap_close) begin
      burst_in = '{addr: gather_addr_q, beats: gather_beats_q, chunk_last: 1'b0};
    end else begin
      burst_in = '{
          addr: gather_q ? gather_addr_q : out_i.addr,
          beats: gather_beats_new,
          chunk_last: out_i.chunk_last
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_q <= 1'b0;
      gather_beats_q <= '0;
    end else if (gap_close) begin
      gather_q <= 1'b0;
    end else if (out_take) begin
      gather_q <= !beat_ends_burst;
      gather_beats_q <= gather_beats_new;
    end
  end

  // The next address is compared only while a burst is open, and the last beat of a page
  // always closes its burst, so the page number is copied rather than incremented.
  always_ff @(posedge clk_i) begin
    if (out_take) begin
      gather_next_q <= {
        out_i.addr[ADDR_W-1:PAGE_SHIFT], out_i.addr[PAGE_SHIFT-1:0] + PAGE_SHIFT'(STRB_W)
      };
      if (!gather_q) begin
        gather_addr_q <= out_i.addr;
      end
    end
  end

  gdr_fifo #(
      .WIDTH($bits(out_burst_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_out_burst (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(burst_push),
      .push_ready_o(burst_push_ready),
      .push_data_i (burst_in),
      .pop_valid_o (burst_valid),
      .pop_ready_i (grant_out),
      .pop_data_o  (burst_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // beat buffer, two bursts deep, so a burst is announced only once all its beats are held
  gdr_ram_1r1w #(
      .WIDTH($bits(w_word_t)),
      .DEPTH(BUF_DEPTH)
  ) u_out_buf (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (buf_read),
      .rd_addr_i(buf_rd_q),
      .rd_data_o(buf_rd_data),
      .wr_en_i  (out_take),
      .wr_addr_i(buf_wr_q),
      .wr_data_i({out_i.data, out_i.keep})
  );

  assign buf_read = (buf_count_q != '0) && ((32'(skid_count) + 32'(buf_pending_q)) < SKID_DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_q <= '0;
      buf_rd_q <= '0;
      buf_count_q <= '0;
      buf_pending_q <= 1'b0;
    end else begin
      buf_pending_q <= buf_read;
      if (out_take) begin
        buf_wr_q <= buf_wr_q + 1'b1;
      end
      if (buf_read) begin
        buf_rd_q <= buf_rd_q + 1'b1;
      end
      if (out_take && !buf_read) begin
        buf_count_q <= buf_count_q + 1'b1;
      end else if (buf_read && !out_take) begin
        buf_count_q <= buf_count_q - 1'b1;
      end
    end
  end

  gdr_fifo #(
      .WIDTH($bits(w_word_t)),
      .DEPTH(SKID_DEPTH)
  ) u_out_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(buf_pending_q),
      // room was checked when the read was issued
      /* verilator lint_off PINCONNECTEMPTY */
      .push_ready_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .push_data_i (buf_rd_data),
      .pop_valid_o (skid_valid),
      .pop_ready_i (skid_pop),
      .pop_data_o  (skid_head),
      .count_o     (skid_count)
  );

  // completion requests split like reads
  assign creq_in = '{addr: cpl_req_i.addr, beats: cpl_req_i.beats, tag: cpl_req_i.tag};

  gdr_fifo #(
      .WIDTH($bits(split_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_cpl_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(cpl_req_valid_i && live_q),
      .push_ready_o(creq_push_ready),
      .push_data_i (creq_in),
      .pop_valid_o (creq_valid),
      .pop_ready_i (creq_load),
      .pop_data_o  (creq_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cpl_req_ready_o = live_q && creq_push_ready;

  always_comb begin
    cpl_beats = burst_room(cpl_addr_q[BEAT_SHIFT+:PAGE_BEAT_W]);
    if (cpl_left_q < BUS_BEATS_W'(cpl_beats)) begin
      cpl_beats = BURST_W'(cpl_left_q);
    end
  end

  assign cpl_final = (BUS_BEATS_W'(cpl_beats) == cpl_left_q);
  assign creq_load = creq_valid && (!cpl_active_q || (grant_cpl && cpl_final));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_active_q <= 1'b0;
      cpl_left_q   <= '0;
    end else if (creq_load) begin
      cpl_active_q <= 1'b1;
      cpl_left_q   <= creq_head.beats;
    end else if (grant_cpl) begin
      cpl_active_q <= !cpl_final;
      cpl_left_q   <= cpl_left_q - BUS_BEATS_W'(cpl_beats);
    end
  end

  // only the beat offset is added, and the page steps when it wraps at 4 KiB
  assign cpl_beat_next = (PAGE_BEAT_W + 1)'(cpl_addr_q[BEAT_SHIFT+:PAGE_BEAT_W])
                       + (PAGE_BEAT_W + 1)'(cpl_beats);
  assign cpl_page_step = cpl_addr_q[ADDR_W-1:PAGE_SHIFT] + 1'b1;

  always_ff @(posedge clk_i) begin
    if (creq_load) begin
      cpl_addr_q <= creq_head.addr;
      cpl_tag_q  <= creq_head.tag;
    end else if (grant_cpl) begin
      cpl_addr_q[BEAT_SHIFT+:PAGE_BEAT_W] <= cpl_beat_next[PAGE_BEAT_W-1:0];
      if (cpl_beat_next[PAGE_BEAT_W]) begin
        cpl_addr_q[ADDR_W-1:PAGE_SHIFT] <= cpl_page_step;
      end
    end
  end

  gdr_fifo #(
      .WIDTH($bits(gdr_wr_data_t)),
      .DEPTH(REQ_DEPTH)
  ) u_cpl_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(cpl_data_valid_i && live_q),
      .push_ready_o(cdata_push_ready),
      .push_data_i (cpl_data_i),
      .pop_valid_o (cdata_valid),
      .pop_ready_i (cdata_pop),
      .pop_data_o  (cdata_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cpl_data_ready_o = live_q && cdata_push_ready;

  // address arbitration, alternating when both sources wait
  assign out_candidate = burst_valid && out_info_ready;
  assign cpl_candidate = cpl_active_q && cpl_info_ready;
  assign issue_slot = (!aw_valid_q || axi_awready_i) && order_push_ready
                   && (32'(outstanding_q) < AXI_OUTSTANDING);
  assign grant_cpl = issue_slot && cpl_candidate && (!out_candidate || (last_grant_q == SRC_OUT));
  assign grant_out = issue_slot && out_candidate && !grant_cpl;
  assign issue = grant_out || grant_cpl;

  always_comb begin
    if (grant_cpl) begin
      aw_next  = '{src: SRC_CPL, addr: cpl_addr_q, beats: cpl_beats};
      order_in = '{src: SRC_CPL, beats: cpl_beats, req_last: cpl_final};
    end else begin
      aw_next  = '{src: SRC_OUT, addr: burst_head.addr, beats: burst_head.beats};
      order_in = '{src: SRC_OUT, beats: burst_head.beats, req_last: burst_head.chunk_last};
    end
  end

  assign aw_fire = aw_valid_q && axi_awready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q   <= 1'b0;
      last_grant_q <= SRC_OUT;
    end else if (issue) begin
      aw_valid_q   <= 1'b1;
      last_grant_q <= grant_cpl ? SRC_CPL : SRC_OUT;
    end else if (aw_fire) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      aw_q <= aw_next;
    end
  end

  assign axi_awid_o = (aw_q.src == SRC_CPL) ? CPL_ID : OUT_ID;
  assign axi_awaddr_o = aw_q.addr;
  assign axi_awlen_o = 8'(aw_q.beats - 1'b1);
  assign axi_awsize_o = SIZE_32B;
  assign axi_awburst_o = BURST_INCR;
  assign axi_awlock_o = 1'b0;
  assign axi_awcache_o = '0;
  assign axi_awprot_o = '0;
  assign axi_awqos_o = '0;
  assign axi_awvalid_o = aw_valid_q;

  // write data in address order, one burst at a time
  gdr_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(issue),
      .push_ready_o(order_push_ready),
      .push_data_i (order_in),
      .pop_valid_o (order_valid),
      .pop_ready_i (w_last_fire),
      .pop_data_o  (order_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign w_src_valid = (order_head.src == SRC_CPL) ? cdata_valid : skid_valid;
  // data leaves only behind an accepted address, so wvalid never waits on awready
  assign axi_wvalid_o = order_valid && (aw_ahead_q != '0) && w_src_valid;
  assign axi_wdata_o = (order_head.src == SRC_CPL) ? cdata_head.data : skid_head.data;
  assign axi_wstrb_o = (order_head.src == SRC_CPL) ? cdata_head.strb : skid_head.strb;
  assign axi_wlast_o = (w_beat_q == order_head.beats - 1'b1);
  assign w_fire = axi_wvalid_o && axi_wready_i;
  assign w_last_fire = w_fire && axi_wlast_o;
  assign skid_pop = w_fire && (order_head.src == SRC_OUT);
  assign cdata_pop = w_fire && (order_head.src == SRC_CPL);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_beat_q <= '0;
      aw_ahead_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (w_last_fire) begin
        w_beat_q <= '0;
      end else if (w_fire) begin
        w_beat_q <= w_beat_q + 1'b1;
      end

      if (aw_fire && !w_last_fire) begin
        aw_ahead_q <= aw_ahead_q + 1'b1;
      end else if (w_last_fire && !aw_fire) begin
        aw_ahead_q <= aw_ahead_q - 1'b1;
      end

      if (issue && !b_fire) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (b_fire && !issue) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // per burst response bookkeeping, one queue per id
  assign b_fire = axi_bvalid_i && axi_bready_o;
  assign b_out = b_fire && (axi_bid_i == OUT_ID);
  assign b_cpl = b_fire && (axi_bid_i == CPL_ID);
  assign cpl_info_in = '{last: cpl_final, tag: cpl_tag_q};

  gdr_fifo #(
      .WIDTH(1),
      .DEPTH(AXI_OUTSTANDING)
  ) u_out_info (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(grant_out),
      .push_ready_o(out_info_ready),
      .push_data_i (burst_head.chunk_last),
      .pop_valid_o (out_info_valid),
      .pop_ready_i (b_out),
      .pop_data_o  (out_info_chunk_last),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  gdr_fifo #(
      .WIDTH($bits(cpl_info_t)),
      .DEPTH(AXI_OUTSTANDING)
  ) u_cpl_info (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(grant_cpl),
      .push_ready_o(cpl_info_ready),
      .push_data_i (cpl_info_in),
      .pop_valid_o (cpl_info_valid),
      .pop_ready_i (b_cpl),
      .pop_data_o  (cpl_info_head),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // errors gather over the bursts of a chunk or a request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_error_q <= 1'b0;
      cpl_error_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_error_q <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_q <= '0;
    end else begin
      done_valid_q <= b_out && out_info_chunk_last;
      rsp_valid_q  <= b_cpl && cpl_info_head.last;
      if (b_out) begin
        done_error_q <= out_error_q || axi_bresp_i[1];
        out_error_q  <= !out_info_chunk_last && (out_error_q || axi_bresp_i[1]);
      end
      if (b_cpl) begin
        rsp_q <= '{error: cpl_error_q || axi_bresp_i[1], tag: cpl_info_head.tag};
        cpl_error_q <= !cpl_info_head.last && (cpl_error_q || axi_bresp_i[1]);
      end
    end
  end

  assign axi_bready_o = live_q;
  assign out_done_valid_o = done_valid_q;
  assign out_done_error_o = done_error_q;
  assign cpl_rsp_valid_o = rsp_valid_q;
  assign cpl_rsp_o = rsp_q;

  `GDR_ASSERT_HOLD(out_hold, out_valid_i, out_ready_o, out_i)
  `GDR_ASSERT_HOLD(cpl_req_hold, cpl_req_valid_i, cpl_req_ready_o, cpl_req_i)
  `GDR_ASSERT_HOLD(cpl_data_hold, cpl_data_valid_i, cpl_data_ready_o, cpl_data_i)
  `GDR_ASSERT_HOLD(aw_hold, axi_awvalid_o, axi_awready_i, {axi_awid_o, axi_awaddr_o, axi_awlen_o})
  `GDR_ASSERT_HOLD(w_hold, axi_wvalid_o, axi_wready_i, {axi_wdata_o, axi_wstrb_o, axi_wlast_o})
  `GDR_ASSERT(out_aligned, out_valid_i |-> (out_i.addr[BEAT_SHIFT-1:0] == '0))
  `GDR_ASSERT(
      cpl_beats_legal,
      cpl_req_valid_i |-> ((cpl_req_i.beats != '0) && (32'(cpl_req_i.beats) <= MAX_REQ_BEATS)))
  `GDR_ASSERT(cpl_aligned, cpl_req_valid_i |-> (cpl_req_i.addr[BEAT_SHIFT-1:0] == '0))
  `GDR_ASSERT(cpl_last_matches,
              cdata_pop |-> (cdata_head.last == (axi_wlast_o && order_head.req_last)))
  `GDR_ASSERT(cpl_burst_in_page, grant_cpl |-> (32'(cpl_beat_next) <= PAGE_BEATS))
  `GDR_ASSERT(gather_below_burst, gather_q |-> (32'(gather_beats_q) < AXI_MAX_BURST))
  `GDR_ASSERT(buffer_in_range, 32'(buf_count_q) <= BUF_DEPTH)
  `GDR_ASSERT(skid_room, buf_pending_q |-> (32'(skid_count) < SKID_DEPTH))
  `GDR_ASSERT(aw_in_boundary, axi_awvalid_o |-> (32'(axi_awaddr_o[$clog2(BOUNDARY)
                              -1:0]) + ((32'(axi_awlen_o) + 1) << BEAT_SHIFT) <= BOUNDARY))
  `GDR_ASSERT(aw_short, axi_awvalid_o |-> (32'(axi_awlen_o) < AXI_MAX_BURST))
  `GDR_ASSERT(aw_aligned, axi_awvalid_o |-> (axi_awaddr_o[BEAT_SHIFT-1:0] == '0))
  `GDR_ASSERT(outstanding_in_range, 32'(outstanding_q) <= AXI_OUTSTANDING)
  `GDR_ASSERT(aw_ahead_in_range, 32'(aw_ahead_q) <= AXI_OUTSTANDING)
  `GDR_ASSERT(w_beat_in_burst, order_valid |-> (w_beat_q < order_head.beats))
  `GDR_ASSERT(b_id_known, axi_bvalid_i |-> ((axi_bid_i == OUT_ID) || (axi_bid_i == CPL_ID)))
  `GDR_ASSERT(b_out_expected, (axi_bvalid_i && (axi_bid_i == OUT_ID)) |-> out_info_valid)
  `GDR_ASSERT(b_cpl_expected, (axi_bvalid_i && (axi_bid_i == CPL_ID)) |-> cpl_info_valid)
  // exclusive access is never requested, so an EXOKAY response is a slave fault
  `GDR_ASSERT(b_not_exokay, axi_bvalid_i |-> (axi_bresp_i != 2'b01))
  `GDR_ASSERT_KNOWN(awvalid_known, axi_awvalid_o)
  `GDR_ASSERT_KNOWN(wvalid_known, axi_wvalid_o)
  `GDR_ASSERT_KNOWN(done_known, out_done_valid_o)
  `GDR_ASSERT_KNOWN(rsp_known, cpl_rsp_valid_o)

endmodule
