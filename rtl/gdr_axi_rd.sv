`include "gdr_assert.svh"

module gdr_axi_rd
  import gdr_pkg::*;
#(
    parameter int unsigned CLIENTS = 2
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic         req_valid_i [CLIENTS],
    output logic         req_ready_o [CLIENTS],
    input  gdr_bus_req_t req_i       [CLIENTS],
    output logic         data_valid_o[CLIENTS],
    input  logic         data_ready_i[CLIENTS],
    output gdr_rd_data_t data_o      [CLIENTS],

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

  localparam int unsigned CLIENT_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam int unsigned BOUNDARY = 4096;
  localparam int unsigned PAGE_SHIFT = $clog2(BOUNDARY);
  localparam int unsigned PAGE_BEATS = BOUNDARY >> BEAT_SHIFT;
  localparam int unsigned PAGE_BEAT_W = $clog2(PAGE_BEATS);
  localparam int unsigned BURST_W = $clog2(AXI_MAX_BURST + 1);
  localparam int unsigned OUTST_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int unsigned MAX_REQ_BEATS = 4096;
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned RET_DEPTH = 2;
  localparam logic [2:0] SIZE_32B = 3'(BEAT_SHIFT);
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [ADDR_W-1:0]      addr;
    logic [BUS_BEATS_W-1:0] beats;
    logic [JID_W-1:0]       tag;
  } split_req_t;

  typedef struct packed {
    logic             last;
    logic [JID_W-1:0] tag;
  } burst_info_t;

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [ADDR_W-1:0]   addr;
    logic [BURST_W-1:0]  beats;
  } ar_beat_t;

  // beats up to the next 4 KiB boundary, capped at one burst
  function automatic logic [BURST_W-1:0] burst_room(input logic [PAGE_BEAT_W-1:0] beat);
    logic [PAGE_BEAT_W:0] room;
    room = (PAGE_BEAT_W + 1)'(PAGE_BEATS) - (PAGE_BEAT_W + 1)'(beat);
    return (room > (PAGE_BEAT_W + 1)'(AXI_MAX_BURST)) ? BURST_W'(AXI_MAX_BURST) : BURST_W'(room);
  endfunction

  logic live_q;

  // per-client split state
  logic [CLIENTS-1:0] push_ready;
  logic [CLIENTS-1:0] head_valid;
  split_req_t head[CLIENTS];
  logic [CLIENTS-1:0] load;
  logic [CLIENTS-1:0] active_q;
  logic [ADDR_W-1:0] addr_q[CLIENTS];
  logic [BUS_BEATS_W-1:0] left_q[CLIENTS];
  logic [JID_W-1:0] tag_q[CLIENTS];
  logic [BURST_W-1:0] beats[CLIENTS];
  logic [CLIENTS-1:0] final_burst;

  // arbitration and address channel
  logic [CLIENTS-1:0] info_ready;
  logic [CLIENTS-1:0] candidate;
  logic [CLIENTS-1:0] grant;
  logic [CLIENT_W-1:0] last_grant_q;
  logic [CLIENT_W-1:0] grant_index;
  logic issue_slot;
  logic issue;
  logic ar_valid_q;
  ar_beat_t ar_q;
  ar_beat_t ar_next;
  logic ar_fire;
  logic [OUTST_W-1:0] outstanding_q;

  // data channel
  logic [CLIENT_W-1:0] r_client;
  logic r_fire;
  logic r_last_fire;
  logic [CLIENTS-1:0] info_valid;
  burst_info_t info_head[CLIENTS];
  logic [CLIENTS-1:0] ret_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // request split per client
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    burst_info_t info_in;
    gdr_rd_data_t ret_in;
    logic r_mine;
    split_req_t req_in;
    logic [E_W-1:0] unused_llrs;
    logic [PAGE_BEAT_W:0] beat_next;
    logic [ADDR_W-PAGE_SHIFT-1:0] page_step;

    // the llr count serves the llr fetch only
    assign req_in = '{addr: req_i[c].addr, beats: req_i[c].beats, tag: req_i[c].tag};
    assign unused_llrs = req_i[c].llrs;

    gdr_fifo #(
        .WIDTH($bits(split_req_t)),
        .DEPTH(REQ_DEPTH)
    ) u_req (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(req_valid_i[c] && live_q),
        .push_ready_o(push_ready[c]),
        .push_data_i (req_in),
        .pop_valid_o (head_valid[c]),
        .pop_ready_i (load[c]),
        .pop_data_o  (head[c]),
        // occupancy is not needed here
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign req_ready_o[c] = live_q && push_ready[c];

    always_comb begin
      beats[c] = burst_room(addr_q[c][BEAT_SHIFT+:PAGE_BEAT_W]);
      if (left_q[c] < BUS_BEATS_W'(beats[c])) begin
        beats[c] = BURST_W'(left_q[c]);
      end
    end

    assign final_burst[c] = (BUS_BEATS_W'(beats[c]) == left_q[c]);
    assign load[c] = head_valid[c] && (!active_q[c] || (grant[c] && final_burst[c]));
    assign candidate[c] = active_q[c] && info_ready[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[c] <= 1'b0;
        left_q[c]   <= '0;
      end else if (load[c]) begin
        active_q[c] <= 1'b1;
        left_q[c]   <= head[c].beats;
      end else if (grant[c]) begin
        active_q[c] <= !final_burst[c];
        left_q[c]   <= left_q[c] - BUS_BEATS_W'(beats[c]);
      end
    end

    // A burst never crosses 4 KiB, so only the beat offset is added. The page steps when the
    // offset wraps, and its increment runs from the register beside the offset add.
    assign beat_next = (PAGE_BEAT_W + 1)'(addr_q[c][BEAT_SHIFT+:PAGE_BEAT_W])
                     + (PAGE_BEAT_W + 1)'(beats[c]);
    assign page_step = addr_q[c][ADDR_W-1:PAGE_SHIFT] + 1'b1;

    always_ff @(posedge clk_i) begin
      if (load[c]) begin
        addr_q[c] <= head[c].addr;
        tag_q[c]  <= head[c].tag;
      end else if (grant[c]) begin
        addr_q[c][BEAT_SHIFT+:PAGE_BEAT_W] <= beat_next[PAGE_BEAT_W-1:0];
        if (beat_next[PAGE_BEAT_W]) begin
          addr_q[c][ADDR_W-1:PAGE_SHIFT] <= page_step;
        end
      end
    end

    // one entry per burst in flight, popped by its last beat
    assign info_in = '{last: final_burst[c], tag: tag_q[c]};
    assign r_mine  = r_fire && (r_client == CLIENT_W'(c));

    gdr_fifo #(
        .WIDTH($bits(burst_info_t)),
        .DEPTH(AXI_OUTSTANDING)
    ) u_info (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(grant[c]),
        .push_ready_o(info_ready[c]),
        .push_data_i (info_in),
        .pop_valid_o (info_valid[c]),
        .pop_ready_i (r_mine && axi_rlast_i),
        .pop_data_o  (info_head[c]),
        // occupancy is not needed here
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // The error flag is the response of this beat alone. A request can carry several
    // descriptors, so a client that needs the error of a whole request gathers it itself.
    assign ret_in = '{
            data: axi_rdata_i,
            last: axi_rlast_i && info_head[c].last,
            error: axi_rresp_i[1],
            tag: info_head[c].tag
        };

    gdr_fifo #(
        .WIDTH($bits(gdr_rd_data_t)),
        .DEPTH(RET_DEPTH)
    ) u_ret (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(r_mine),
        .push_ready_o(ret_ready[c]),
        .push_data_i (ret_in),
        .pop_valid_o (data_valid_o[c]),
        .pop_ready_i (data_ready_i[c]),
        .pop_data_o  (data_o[c]),
        // occupancy is not needed here
        /* verilator lint_off PINCONNECTEMPTY */
        .count_o     ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // hold checks by hand: verilator 5.052 shares the $past state of an assertion across
    // generate iterations, so GDR_ASSERT_HOLD inside this loop compares the wrong client
`ifndef SYNTHESIS
    logic req_stalled_q;
    logic data_stalled_q;
    gdr_bus_req_t req_held_q;
    gdr_rd_data_t data_held_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_stalled_q  <= 1'b0;
        data_stalled_q <= 1'b0;
      end else begin
        req_stalled_q  <= req_valid_i[c] && !req_ready_o[c];
        data_stalled_q <= data_valid_o[c] && !data_ready_i[c];
      end
    end

    always_ff @(posedge clk_i) begin
      req_held_q  <= req_i[c];
      data_held_q <= data_o[c];
    end
`endif

    `GDR_ASSERT(req_hold, req_stalled_q |-> (req_valid_i[c] && (req_i[c] == req_held_q)))
    `GDR_ASSERT(data_hold, data_stalled_q |-> (data_valid_o[c] && (data_o[c] == data_held_q)))
    `GDR_ASSERT(
        req_beats_legal,
        req_valid_i[c] |-> ((req_i[c].beats != '0) && (32'(req_i[c].beats) <= MAX_REQ_BEATS)))
    `GDR_ASSERT(req_aligned, req_valid_i[c] |-> (req_i[c].addr[BEAT_SHIFT-1:0] == '0))
    `GDR_ASSERT(info_room, grant[c] |-> info_ready[c])
    `GDR_ASSERT(burst_in_page, grant[c] |-> (32'(beat_next) <= PAGE_BEATS))
    `GDR_ASSERT(r_expected, r_mine |-> info_valid[c])
    `GDR_ASSERT_KNOWN(data_valid_known, data_valid_o[c])
  end

  // round robin from the client after the last grant
  always_comb begin
    logic found;
    found = 1'b0;
    grant_index = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (!found && candidate[c] && (CLIENT_W'(c) > last_grant_q)) begin
        found = 1'b1;
        grant_index = CLIENT_W'(c);
      end
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (!found && candidate[c]) begin
        found = 1'b1;
        grant_index = CLIENT_W'(c);
      end
    end
  end

  assign issue_slot = (!ar_valid_q || axi_arready_i) && (32'(outstanding_q) < AXI_OUTSTANDING);
  assign issue = issue_slot && (candidate != '0);

  always_comb begin
    grant = '0;
    grant[grant_index] = issue;
  end

  always_comb begin
    ar_next = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (grant[c]) begin
        ar_next = '{client: CLIENT_W'(c), addr: addr_q[c], beats: beats[c]};
      end
    end
  end

  assign ar_fire = ar_valid_q && axi_arready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q   <= 1'b0;
      last_grant_q <= '0;
    end else if (issue) begin
      ar_valid_q   <= 1'b1;
      last_grant_q <= grant_index;
    end else if (ar_fire) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_q <= ar_next;
    end
  end

  // bursts count from address issue to their last data beat
  assign r_client = axi_rid_i[CLIENT_W-1:0];
  assign r_fire = axi_rvalid_i && axi_rready_o;
  assign r_last_fire = r_fire && axi_rlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (issue && !r_last_fire) begin
      outstanding_q <= outstanding_q + 1'b1;
    end else if (r_last_fire && !issue) begin
      outstanding_q <= outstanding_q - 1'b1;
    end
  end

  assign axi_arid_o = AXI_ID_W'(ar_q.client);
  assign axi_araddr_o = ar_q.addr;
  assign axi_arlen_o = 8'(ar_q.beats - 1'b1);
  assign axi_arsize_o = SIZE_32B;
  assign axi_arburst_o = BURST_INCR;
  assign axi_arlock_o = 1'b0;
  assign axi_arcache_o = '0;
  assign axi_arprot_o = '0;
  assign axi_arqos_o = '0;
  assign axi_arvalid_o = ar_valid_q;

  // a full return buffer of either client holds the shared data channel
  assign axi_rready_o = live_q && (&ret_ready);

  `GDR_ASSERT_HOLD(ar_hold, axi_arvalid_o, axi_arready_i, {axi_arid_o, axi_araddr_o, axi_arlen_o})
  `GDR_ASSERT(ar_in_boundary, axi_arvalid_o |-> (32'(axi_araddr_o[$clog2(BOUNDARY)
                              -1:0]) + ((32'(axi_arlen_o) + 1) << BEAT_SHIFT) <= BOUNDARY))
  `GDR_ASSERT(ar_short, axi_arvalid_o |-> (32'(axi_arlen_o) < AXI_MAX_BURST))
  `GDR_ASSERT(ar_aligned, axi_arvalid_o |-> (axi_araddr_o[BEAT_SHIFT-1:0] == '0))
  `GDR_ASSERT(outstanding_in_range, 32'(outstanding_q) <= AXI_OUTSTANDING)
  `GDR_ASSERT(r_id_known_client, axi_rvalid_i |-> (32'(axi_rid_i) < CLIENTS))
  // exclusive access is never requested, so an EXOKAY response is a slave fault
  `GDR_ASSERT(r_not_exokay, axi_rvalid_i |-> (axi_rresp_i != 2'b01))
  `GDR_ASSERT(r_within_outstanding, axi_rvalid_i |-> (outstanding_q != '0))
  `GDR_ASSERT_KNOWN(arvalid_known, axi_arvalid_o)
  `GDR_ASSERT_KNOWN(rready_known, axi_rready_o)

endmodule
