`include "gdr_assert.svh"

module gdr_queue_fetch
  import gdr_pkg::*;
#(
    parameter bit INLINE = 1'b0,
    parameter int unsigned BUF_DEPTH = 4
) (
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // fetch permission from the queue state
    input  logic           [NUM_QUEUES-1:0] allow_i,
    input  logic           [NUM_QUEUES-1:0] block_i,
    input  logic           [           2:0] limit_i      [NUM_QUEUES],
    input  logic           [          15:0] desc_ci_i    [NUM_QUEUES],
    input  gdr_queue_cfg_t                  queue_cfg_i  [NUM_QUEUES],
    output logic                            fetch_valid_o,
    output logic           [   QUEUE_W-1:0] fetch_queue_o,
    output logic           [           2:0] fetch_count_o,

    // host memory reads (LA)
    output logic         desc_rd_req_valid_o,
    input  logic         desc_rd_req_ready_i,
    output gdr_bus_req_t desc_rd_req_o,
    input  logic         desc_rd_data_valid_i,
    output logic         desc_rd_data_ready_o,
    input  gdr_rd_data_t desc_rd_data_i,

    // on-chip ring reads (IN)
    output logic               ring_rd_valid_o,
    input  logic               ring_rd_ready_i,
    output logic [QUEUE_W-1:0] ring_rd_queue_o,
    output logic [ SLOT_W-1:0] ring_rd_slot_o,
    input  logic [ DESC_W-1:0] ring_rd_data_i,

    // descriptors to the parser
    output logic      desc_valid_o,
    input  logic      desc_ready_i,
    output gdr_jid_t  desc_jid_o,
    output gdr_desc_t desc_o,
    output logic      desc_error_o
);

  localparam int unsigned PTR_W = $clog2(BUF_DEPTH);
  localparam int unsigned CNT_W = PTR_W + 1;
  localparam int unsigned BUF_ENTRIES = NUM_QUEUES * BUF_DEPTH;
  localparam int unsigned HALF_W = DESC_W / 2;
  localparam int unsigned HIGH_USED = 128;
  localparam int unsigned HIGH_W = HIGH_USED + SLOT_W + 1;

  // per-queue buffer state
  logic [     CNT_W-1:0] count_q       [NUM_QUEUES];
  logic [     CNT_W-1:0] reserved_q    [NUM_QUEUES];
  logic [     PTR_W-1:0] wr_ptr_q      [NUM_QUEUES];
  logic [     PTR_W-1:0] rd_ptr_q      [NUM_QUEUES];
  logic [NUM_QUEUES-1:0] room;
  logic [NUM_QUEUES-1:0] nonempty;
  logic [NUM_QUEUES-1:0] busy;

  // pick
  logic [NUM_QUEUES-1:0] candidates;
  logic [NUM_QUEUES-1:0] picked_q;
  logic [NUM_QUEUES-1:0] fetch_above_q;
  logic [NUM_QUEUES-1:0] upper;
  logic [NUM_QUEUES-1:0] first;
  logic [NUM_QUEUES-1:0] grant;
  logic [           2:0] queue_count   [NUM_QUEUES];
  logic                  pick;
  logic [   QUEUE_W-1:0] pick_queue;
  logic [           2:0] pick_count;
  logic                  pick_able;

  // buffer writes
  logic                  lo_wr_en;
  logic                  hi_wr_en;
  logic [   QUEUE_W-1:0] wr_queue;
  logic [    HALF_W-1:0] lo_wr_data;
  logic [    HIGH_W-1:0] hi_wr_data;
  logic                  entry_done;

  // buffer reads
  logic [   QUEUE_W-1:0] out_rr_q;
  logic                  out_read;
  logic [   QUEUE_W-1:0] out_queue;
  logic                  out_valid_q;
  logic [   QUEUE_W-1:0] out_queue_q;
  logic [    HALF_W-1:0] lo_rd_data;
  logic [    HIGH_W-1:0] hi_rd_data;

  function automatic logic [QUEUE_W-1:0] rr_pick(input logic [NUM_QUEUES-1:0] request,
                                                 input logic [QUEUE_W-1:0] last);
    logic [QUEUE_W-1:0] choice;
    logic found;
    choice = last;
    found  = 1'b0;
    for (int offset = 1; offset <= NUM_QUEUES; offset++) begin
      logic [QUEUE_W-1:0] q;
      q = last + QUEUE_W'(offset);
      if (!found && request[q]) begin
        choice = q;
        found  = 1'b1;
      end
    end
    return choice;
  endfunction

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_state
    assign room[q] = (reserved_q[q] < CNT_W'(BUF_DEPTH));
    assign nonempty[q] = (count_q[q] != '0);
  end

  // a queue picked in the previous cycle is masked, its permission is one cycle old
  assign candidates = allow_i & ~block_i & room & ~picked_q & ~busy;

  // round robin as a one-hot grant: the lowest candidate above the last pick, else the lowest
  assign upper = candidates & fetch_above_q;
  assign first = (upper != '0) ? upper : candidates;
  assign grant = first & (~first + 1'b1);

  always_comb begin
    pick_queue = '0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      pick_queue |= grant[q] ? QUEUE_W'(q) : '0;
    end
  end

  // every queue's count is formed beside the grant and selected by it
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_count
    logic [2:0] space;
    assign space = 3'(CNT_W'(BUF_DEPTH) - reserved_q[q]);
    assign queue_count[q] = INLINE ? 3'd1 : ((limit_i[q] < space) ? limit_i[q] : space);
  end

  always_comb begin
    pick_count = '0;
    for (int unsigned q = 0; q < NUM_QUEUES; q++) begin
      pick_count |= grant[q] ? queue_count[q] : '0;
    end
  end

  assign pick = pick_able && (candidates != '0) && (pick_count != '0);
  assign fetch_valid_o = pick;
  assign fetch_queue_o = pick_queue;
  assign fetch_count_o = pick_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q <= '0;
      fetch_above_q <= ~NUM_QUEUES'(1);
    end else begin
      picked_q <= '0;
      if (pick) begin
        picked_q <= grant;
        fetch_above_q <= ~((grant << 1) - 1'b1);
      end
    end
  end

  if (INLINE) begin : g_ring
    logic               rd_pending_q;
    logic [QUEUE_W-1:0] rd_queue_q;
    logic [ SLOT_W-1:0] rd_slot_q;

    // one read per cycle from the on-chip ring
    assign busy = '0;
    assign pick_able = ring_rd_ready_i;
    assign ring_rd_valid_o = (candidates != '0);
    assign ring_rd_queue_o = pick_queue;
    assign ring_rd_slot_o = desc_ci_i[pick_queue][SLOT_W-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rd_pending_q <= 1'b0;
        rd_queue_q <= '0;
        rd_slot_q <= '0;
      end else begin
        rd_pending_q <= pick;
        if (pick) begin
          rd_queue_q <= pick_queue;
          rd_slot_q  <= ring_rd_slot_o;
        end
      end
    end

    assign lo_wr_en = rd_pending_q;
    assign hi_wr_en = rd_pending_q;
    assign wr_queue = rd_queue_q;
    assign lo_wr_data = ring_rd_data_i[HALF_W-1:0];
    assign hi_wr_data = {1'b0, rd_slot_q, ring_rd_data_i[HALF_W+:HIGH_USED]};
    assign entry_done = rd_pending_q;

    assign desc_rd_req_valid_o = 1'b0;
    assign desc_rd_req_o = '0;
    assign desc_rd_data_ready_o = 1'b0;

    // host-memory ports and ring geometry are unused in this build
    logic unused_host;
    assign unused_host = ^{queue_cfg_i[0], desc_rd_req_ready_i, desc_rd_data_valid_i, desc_rd_data_i,
                           ring_rd_data_i[DESC_W-1:HALF_W+HIGH_USED]};

    `GDR_ASSERT(ring_read_granted, rd_pending_q |-> $past(ring_rd_valid_o && ring_rd_ready_i))
  end else begin : g_bus
    // request formation: pick, low address half, high address half
    localparam int unsigned OFFSET_W = 16 + 6;

    logic         [NUM_QUEUES-1:0] busy_q;
    logic                          sel_valid_q;
    logic         [   QUEUE_W-1:0] sel_queue_q;
    logic         [           2:0] sel_count_q;
    logic         [          15:0] sel_index_q;
    logic                          low_valid_q;
    logic         [   QUEUE_W-1:0] low_queue_q;
    logic         [           2:0] low_count_q;
    logic         [    SLOT_W-1:0] low_slot_q;
    logic         [          32:0] low_sum_q;
    logic         [          31:0] low_base_hi_q;
    logic                          req_valid_q;
    gdr_bus_req_t                  req_q;

    logic         [NUM_QUEUES-1:0] first_error_q;
    logic         [NUM_QUEUES-1:0] second_half_q;
    logic         [    SLOT_W-1:0] arrive_slot_q [NUM_QUEUES];
    gdr_jid_t                      beat_jid;
    logic                          beat;

    // one request per queue in flight
    assign busy = busy_q;
    assign pick_able = !sel_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sel_valid_q <= 1'b0;
        sel_queue_q <= '0;
        sel_count_q <= '0;
        sel_index_q <= '0;
        low_valid_q <= 1'b0;
        low_queue_q <= '0;
        low_count_q <= '0;
        low_slot_q <= '0;
        low_sum_q <= '0;
        low_base_hi_q <= '0;
        req_valid_q <= 1'b0;
        req_q <= '0;
      end else begin
        if (pick) begin
          sel_valid_q <= 1'b1;
          sel_queue_q <= pick_queue;
          sel_count_q <= pick_count;
          sel_index_q <= desc_ci_i[pick_queue];
        end else if (sel_valid_q && !low_valid_q) begin
          sel_valid_q <= 1'b0;
        end

        if (sel_valid_q && !low_valid_q) begin
          logic [4:0] log2;
          logic [15:0] mask;
          logic [OFFSET_W-1:0] offset;
          log2   = queue_cfg_i[sel_queue_q].desc_ring_log2;
          mask   = (log2 >= 5'd16) ? 16'hffff : ((16'd1 << log2[3:0]) - 1'b1);
          offset = {sel_index_q & mask, 6'd0};
          low_valid_q <= 1'b1;
          low_queue_q <= sel_queue_q;
          low_count_q <= sel_count_q;
          low_slot_q <= sel_index_q[SLOT_W-1:0];
          low_sum_q <= {1'b0, queue_cfg_i[sel_queue_q].desc_base[31:6], 6'd0} + 33'(offset);
          low_base_hi_q <= queue_cfg_i[sel_queue_q].desc_base[63:32];
        end else if (low_valid_q && (!req_valid_q || desc_rd_req_ready_i)) begin
          low_valid_q <= 1'b0;
        end

        if (low_valid_q && (!req_valid_q || desc_rd_req_ready_i)) begin
          req_valid_q <= 1'b1;
          req_q.addr  <= {low_base_hi_q + 32'(low_sum_q[32]), low_sum_q[31:0]};
          req_q.beats <= BUS_BEATS_W'({low_count_q, 1'b0});
          req_q.llrs  <= '0;
          req_q.tag   <= {low_queue_q, low_slot_q};
        end else if (desc_rd_req_ready_i) begin
          req_valid_q <= 1'b0;
        end
      end
    end

    assign desc_rd_req_valid_o = req_valid_q;
    assign desc_rd_req_o = req_q;

    // space is reserved before the request, so data is always taken
    assign desc_rd_data_ready_o = 1'b1;
    assign beat = desc_rd_data_valid_i;
    assign beat_jid = gdr_jid_t'(desc_rd_data_i.tag);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q <= '0;
        first_error_q <= '0;
        second_half_q <= '0;
        for (int q = 0; q < NUM_QUEUES; q++) begin
          arrive_slot_q[q] <= '0;
        end
      end else begin
        if (pick) begin
          busy_q[pick_queue] <= 1'b1;
          arrive_slot_q[pick_queue] <= desc_ci_i[pick_queue][SLOT_W-1:0];
        end
        if (beat) begin
          second_half_q[beat_jid.queue] <= !second_half_q[beat_jid.queue];
          if (!second_half_q[beat_jid.queue]) begin
            first_error_q[beat_jid.queue] <= desc_rd_data_i.error;
          end else begin
            arrive_slot_q[beat_jid.queue] <= arrive_slot_q[beat_jid.queue] + 1'b1;
          end
          if (desc_rd_data_i.last) begin
            busy_q[beat_jid.queue] <= 1'b0;
          end
        end
      end
    end

    assign lo_wr_en = beat && !second_half_q[beat_jid.queue];
    assign hi_wr_en = beat && second_half_q[beat_jid.queue];
    assign wr_queue = beat_jid.queue;
    assign lo_wr_data = desc_rd_data_i.data;
    assign hi_wr_data = {
      first_error_q[beat_jid.queue] || desc_rd_data_i.error,
      arrive_slot_q[beat_jid.queue],
      desc_rd_data_i.data[HIGH_USED-1:0]
    };
    assign entry_done = hi_wr_en;

    assign ring_rd_valid_o = 1'b0;
    assign ring_rd_queue_o = '0;
    assign ring_rd_slot_o = '0;

    // on-chip ring ports are unused in this build
    logic unused_ring;
    assign unused_ring = ^{ring_rd_ready_i, ring_rd_data_i, beat_jid.slot};

    `GDR_ASSERT_HOLD(req_hold, desc_rd_req_valid_o, desc_rd_req_ready_i, desc_rd_req_o)
    `GDR_ASSERT(beat_for_busy_queue, beat |-> busy_q[beat_jid.queue])
    `GDR_ASSERT(last_on_second_half, beat && desc_rd_data_i.last |-> second_half_q[beat_jid.queue])
  end

  // buffer storage, first and second halves of each descriptor
  gdr_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(BUF_ENTRIES)
  ) u_buf_lo (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (out_read),
      .rd_addr_i({out_queue, rd_ptr_q[out_queue]}),
      .rd_data_o(lo_rd_data),
      .wr_en_i  (lo_wr_en),
      .wr_addr_i({wr_queue, wr_ptr_q[wr_queue]}),
      .wr_data_i(lo_wr_data)
  );

  gdr_ram_1r1w #(
      .WIDTH(HIGH_W),
      .DEPTH(BUF_ENTRIES)
  ) u_buf_hi (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (out_read),
      .rd_addr_i({out_queue, rd_ptr_q[out_queue]}),
      .rd_data_o(hi_rd_data),
      .wr_en_i  (hi_wr_en),
      .wr_addr_i({wr_queue, wr_ptr_q[wr_queue]}),
      .wr_data_i(hi_wr_data)
  );

  // buffer pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        count_q[q] <= '0;
        reserved_q[q] <= '0;
        wr_ptr_q[q] <= '0;
        rd_ptr_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic add;
        logic take;
        add  = entry_done && (wr_queue == QUEUE_W'(q));
        take = out_read && (out_queue == QUEUE_W'(q));
        if (add) begin
          wr_ptr_q[q] <= wr_ptr_q[q] + 1'b1;
        end
        if (take) begin
          rd_ptr_q[q] <= rd_ptr_q[q] + 1'b1;
        end
        count_q[q] <= count_q[q] + CNT_W'(add) - CNT_W'(take);
        reserved_q[q] <= reserved_q[q] + ((pick && (pick_queue == QUEUE_W'(q))) ?
            CNT_W'(pick_count) : '0) - CNT_W'(take);
      end
    end
  end

  // round robin hand-off to the parser
  assign out_queue = rr_pick(nonempty, out_rr_q);
  assign out_read  = (nonempty != '0) && (!out_valid_q || desc_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_queue_q <= '0;
      out_rr_q <= '0;
    end else begin
      if (out_read) begin
        out_valid_q <= 1'b1;
        out_queue_q <= out_queue;
        out_rr_q <= out_queue;
      end else if (desc_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign desc_valid_o = out_valid_q;
  assign desc_jid_o = {out_queue_q, hi_rd_data[HIGH_USED+:SLOT_W]};
  assign desc_error_o = hi_rd_data[HIGH_W-1];
  assign desc_o = gdr_desc_unpack(
      {(DESC_W - HALF_W - HIGH_USED)'(0), hi_rd_data[HIGH_USED-1:0], lo_rd_data}
  );

  `GDR_ASSERT_HOLD(desc_hold, desc_valid_o, desc_ready_i, {desc_jid_o, desc_o, desc_error_o})
  `GDR_ASSERT_KNOWN(desc_valid_known, desc_valid_o)
  `GDR_ASSERT_KNOWN(fetch_known, fetch_valid_o)
  `GDR_ASSERT(pick_has_room, pick |-> room[pick_queue])
  `GDR_ASSERT(grant_onehot, $onehot0(grant))
  `GDR_ASSERT(grant_is_candidate, (grant & ~candidates) == '0)
  `GDR_ASSERT(count_within_reserve, (count_q[fetch_queue_o] <= reserved_q[fetch_queue_o]))
  `GDR_ASSERT(reserve_within_depth, 32'(reserved_q[fetch_queue_o]) <= BUF_DEPTH)

endmodule
