`include "gdr_prove.svh"

module gdr_pool_share_prop
  import gdr_pkg::*;
  import gdr_pool_pkg::*;
#(
    parameter bit INLINE = 1'b0,
    parameter int unsigned PAGE_COUNT = 8,
    parameter int unsigned SHARE_W = 3,
    parameter int unsigned WRITE_W = 1,
    parameter int unsigned BEATS_W = 9,
    parameter int unsigned AMOUNT_W = CHAIN_PAGES_W,
    parameter int unsigned PAYLOAD_W = 2,
    localparam int unsigned STIM_W = WRITE_W + QUEUE_W + NUM_QUEUES * SHARE_W + QUEUE_W + 1
        + AMOUNT_W + 1 + QUEUE_W + AMOUNT_W + 1 + JID_W + 1 + JID_W + BEATS_W
        + 2 * PAYLOAD_W + 2
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic [WRITE_W-1:0] write_raw;
  logic [QUEUE_W-1:0] write_queue;
  logic [NUM_QUEUES-1:0][SHARE_W-1:0] share_value;
  logic [QUEUE_W-1:0] beat_queue;
  logic alloc_raw;
  logic [AMOUNT_W-1:0] resv_raw;
  logic splice_raw;
  logic [QUEUE_W-1:0] splice_queue;
  logic [AMOUNT_W-1:0] splice_raw_pages;
  logic rd_en;
  gdr_jid_t rd_jid;
  logic fetch_raw;
  gdr_jid_t fetch_jid;
  logic [BEATS_W-1:0] fetch_beats;
  logic [PAYLOAD_W-1:0] fetch_addr;
  logic [PAYLOAD_W-1:0] fetch_llrs;
  logic chain_free;
  logic llr_ready;

  gdr_queue_cfg_t queue_cfg[NUM_QUEUES];
  logic alloc;
  logic [CHAIN_PAGES_W-1:0] resv_used;
  logic splice_valid;
  logic [CHAIN_PAGES_W-1:0] splice_pages;
  logic [CHAIN_PAGES_W-1:0] resv_rd_pages;
  logic [NUM_QUEUES-1:0] room;
  logic [POOL_USED_W-1:0] used[NUM_QUEUES];
  logic fetch_valid;
  logic fetch_ready;
  gdr_bus_req_t fetch_req;
  logic fetch_take;
  logic llr_valid;
  gdr_bus_req_t llr_req;

  // shares and the counts of every queue
  logic [NUM_QUEUES-1:0][SHARE_W-1:0] share_q;
  logic [NUM_QUEUES-1:0] stable_q;
  logic [NUM_QUEUES-1:0] share_change;
  logic [NUM_QUEUES-1:0][31:0] used_q;
  logic [NUM_QUEUES-1:0][31:0] resv_q;
  logic [NUM_QUEUES-1:0][31:0] held_before_q;
  logic [NUM_QUEUES-1:0] untouched_q;
  logic [NUM_QUEUES-1:0] at_share_q;
  logic [31:0] used_total;
  logic [31:0] fetch_pages;
  logic [31:0] fetch_pages_now;
  logic [31:0] fetch_pages_next;
  logic fetch_fits_now;
  logic fetch_fits_next;
  logic fetch_handshake;
  logic [QUEUE_W-1:0] fetch_queue;

  // job reservations and the forwarded request
  logic [NUM_QUEUES*RING_SLOTS-1:0] resv_known_q;
  logic [NUM_QUEUES*RING_SLOTS-1:0][CHAIN_PAGES_W-1:0] resv_table_q;
  logic rd_check_q;
  logic [CHAIN_PAGES_W-1:0] rd_expected_q;
  logic out_valid_q;
  gdr_bus_req_t out_req_q;

  assign {write_raw, write_queue, share_value, beat_queue, alloc_raw, resv_raw, splice_raw,
          splice_queue, splice_raw_pages, rd_en, rd_jid, fetch_raw, fetch_jid, fetch_beats,
          fetch_addr, fetch_llrs, chain_free, llr_ready} = stim_i;

  always_comb begin
    used_total = '0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      queue_cfg[q] = '0;
      queue_cfg[q].pool_share = (POOL_PAGE_W + 1)'(share_q[q]);
      used_total += used_q[q];
    end
  end

  // A page is taken only while one is free. The inline pool takes it only while the queue has
  // room, and the look-aside pool draws it from the reservation, at most 64 pages in one beat.
  always_comb begin
    logic [31:0] resv_bound;
    resv_bound = (resv_q[beat_queue] < CHAIN_MAX_PAGES) ? resv_q[beat_queue] : CHAIN_MAX_PAGES;
    resv_used = CHAIN_PAGES_W'((32'(resv_raw) <= resv_bound) ? 32'(resv_raw) : resv_bound);
    if (INLINE) begin
      resv_used = '0;
      alloc = alloc_raw && (used_total < PAGE_COUNT) && room[beat_queue];
    end else begin
      alloc = alloc_raw && (used_total < PAGE_COUNT) && (resv_used != '0);
    end
  end

  // a splice returns one chain of the queue, at most 64 pages and no more than the queue holds
  always_comb begin
    logic [31:0] held_bound;
    held_bound = (used_q[splice_queue] < CHAIN_MAX_PAGES) ? used_q[splice_queue] : CHAIN_MAX_PAGES;
    splice_valid = splice_raw;
    splice_pages = CHAIN_PAGES_W'((32'(splice_raw_pages) <= held_bound) ? 32'(splice_raw_pages)
                                                                        : held_bound);
  end

  // a parsed job has 1 to 4,096 beats at a 32-byte aligned address, and the inline build issues
  // no requests
  always_comb begin
    fetch_req = '0;
    fetch_req.addr = ADDR_W'(fetch_addr) << 5;
    fetch_req.beats = BUS_BEATS_W'(fetch_beats);
    fetch_req.llrs = E_W'(fetch_llrs);
    fetch_req.tag = fetch_jid;
    fetch_valid = !INLINE && fetch_raw && (fetch_beats != '0) && (32'(fetch_beats) <= 4096);
  end

  gdr_pool_share #(
      .INLINE(INLINE)
  ) u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .queue_cfg_i          (queue_cfg),
      .beat_queue_i         (beat_queue),
      .alloc_i              (alloc),
      .resv_used_i          (resv_used),
      .splice_valid_i       (splice_valid),
      .splice_queue_i       (splice_queue),
      .splice_pages_i       (splice_pages),
      .resv_rd_en_i         (rd_en),
      .resv_rd_jid_i        (rd_jid),
      .resv_rd_pages_o      (resv_rd_pages),
      .room_o               (room),
      .used_o               (used),
      .fetch_req_valid_i    (fetch_valid),
      .fetch_req_ready_o    (fetch_ready),
      .fetch_req_i          (fetch_req),
      .fetch_chain_free_i   (chain_free),
      .fetch_take_o         (fetch_take),
      .llr_fetch_req_valid_o(llr_valid),
      .llr_fetch_req_ready_i(llr_ready),
      .llr_fetch_req_o      (llr_req)
  );

  // share check of the request
  assign fetch_queue = fetch_jid.queue;
  assign fetch_handshake = fetch_valid && fetch_ready;
  assign fetch_pages = (32'(fetch_beats) + 63) >> 6;
  assign fetch_pages_now = used_q[fetch_queue] + resv_q[fetch_queue] + fetch_pages;
  assign fetch_fits_now = fetch_pages_now <= 32'(share_q[fetch_queue]);

  // The share check may count the pages returned in its own cycle, so a forward is checked against
  // the counts after that cycle and must happen whenever the counts before it leave room.
  always_comb begin
    fetch_pages_next = fetch_pages_now;
    if (beat_queue == fetch_queue) begin
      fetch_pages_next = fetch_pages_next + (alloc ? 32'd1 : 32'd0) - 32'(resv_used);
    end
    if (splice_valid && (splice_queue == fetch_queue)) begin
      fetch_pages_next = fetch_pages_next - 32'(splice_pages);
    end
  end
  assign fetch_fits_next = fetch_pages_next <= 32'(share_q[fetch_queue]);

  // shares are written at any time and count for the decisions after the write
  always_comb begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      share_change[q] = (&write_raw) && (write_queue == QUEUE_W'(q)) && (share_q[q] != share_value[q]);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      if (!rst_ni || share_change[q]) begin
        share_q[q] <= share_value[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stable_q <= '1;
      used_q <= '0;
      resv_q <= '0;
      held_before_q <= '0;
      untouched_q <= '0;
      at_share_q <= '0;
      resv_known_q <= '0;
      rd_check_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
        logic beat_here;
        logic splice_here;
        beat_here = (beat_queue == QUEUE_W'(q));
        splice_here = splice_valid && (splice_queue == QUEUE_W'(q));
        used_q[q] <= used_q[q] + ((alloc && beat_here) ? 32'd1 : 32'd0)
            - (splice_here ? 32'(splice_pages) : 32'd0);
        resv_q[q] <= resv_q[q] + ((fetch_handshake && (fetch_queue == QUEUE_W'(q))) ? fetch_pages : 32'd0)
            - (beat_here ? 32'(resv_used) : 32'd0);
        held_before_q[q] <= used_q[q];
        untouched_q[q] <= !(alloc && beat_here) && !splice_here;
        at_share_q[q] <= used_q[q] >= 32'(share_q[q]);
        if (share_change[q]) begin
          stable_q[q] <= 1'b0;
        end
      end

      // A read in the cycle a request of the same job is taken is not checked, because the pool
      // takes that job's pages from its own register.
      rd_check_q <= rd_en && resv_known_q[rd_jid] && !(fetch_handshake && (fetch_jid == rd_jid));
      rd_expected_q <= resv_table_q[rd_jid];
      if (fetch_handshake) begin
        resv_known_q[fetch_jid] <= 1'b1;
        resv_table_q[fetch_jid] <= CHAIN_PAGES_W'(fetch_pages);
      end

      // the forwarded address carries the sparse mark: no page of the queue in use or reserved
      if (fetch_handshake) begin
        out_valid_q <= 1'b1;
        out_req_q <= fetch_req;
        out_req_q.addr[0] <= (used_q[fetch_queue] == '0) && (resv_q[fetch_queue] == '0);
      end else if (llr_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // counts of each queue
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    `GDR_PROVE(p_used, 32'(used[q]) == used_q[q])
    `GDR_PROVE(p_untouched, !untouched_q[q] || (32'(used[q]) == held_before_q[q]))
    if (INLINE) begin : g_inline
      `GDR_PROVE(p_room, room[q] == (used_q[q] < 32'(share_q[q])))
      `GDR_PROVE(p_within_share, !stable_q[q] || (32'(used[q]) <= 32'(share_q[q])))
      `GDR_PROVE(p_refused_at_share, !at_share_q[q] || (32'(used[q]) <= held_before_q[q]))
      `GDR_PROVE_COVER(c_full, stable_q[q] && (share_q[q] > SHARE_W'(2)) && (used_q[q] == 32'(share_q[q])))
    end else begin : g_lookaside
      `GDR_PROVE(p_within_share, !stable_q[q] || (32'(used[q]) + resv_q[q] <= 32'(share_q[q])))
      `GDR_PROVE_COVER(c_full, stable_q[q] && (share_q[q] > SHARE_W'(2)) && (used_q[q] != 0)
                               && (used_q[q] + resv_q[q] == 32'(share_q[q])))
    end
  end

  // prefetch forward and reservation read
  `GDR_PROVE(p_take, fetch_take == fetch_handshake)
  `GDR_PROVE(p_forward_rule, !fetch_handshake || (chain_free && fetch_fits_next && (!out_valid_q || llr_ready)))
  `GDR_PROVE(p_forward_progress, !(fetch_valid && chain_free && fetch_fits_now && !out_valid_q) || fetch_ready)
  `GDR_PROVE(p_out_valid, llr_valid == out_valid_q)
  `GDR_PROVE(p_out_req, !out_valid_q || (llr_req == out_req_q))
  `GDR_PROVE_COVER(c_forward_sparse, out_valid_q && out_req_q.addr[0])
  `GDR_PROVE_COVER(c_forward_not_sparse, out_valid_q && !out_req_q.addr[0])
  `GDR_PROVE(p_resv_read, !rd_check_q || (resv_rd_pages == rd_expected_q))

  `GDR_PROVE_COVER(c_splice_with_alloc, alloc && splice_valid && (splice_queue == beat_queue))

  if (!INLINE) begin : g_forward
    `GDR_PROVE_COVER(c_refused, fetch_valid && chain_free && !fetch_fits_now && !out_valid_q)
    `GDR_PROVE_COVER(c_forward_to_share, fetch_handshake && (fetch_pages_now == 32'(share_q[fetch_queue])))
    `GDR_PROVE_COVER(c_resv_read, rd_check_q && (rd_expected_q > CHAIN_PAGES_W'(1)))
  end

endmodule
