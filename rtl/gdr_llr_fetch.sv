`include "gdr_assert.svh"

module gdr_llr_fetch
  import gdr_pkg::*;
(
    input logic clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic         req_valid_i,
    output logic         req_ready_o,
    input  gdr_bus_req_t req_i,

    output logic         rd_req_valid_o,
    input  logic         rd_req_ready_i,
    output gdr_bus_req_t rd_req_o,
    input  logic         rd_data_valid_i,
    output logic         rd_data_ready_o,
    input  gdr_rd_data_t rd_data_i,

    output logic                  pool_wr_valid_o,
    input  logic                  pool_wr_ready_i,
    output gdr_jid_t              pool_wr_jid_o,
    output logic     [ GEN_W-1:0] pool_wr_gen_o,
    output logic     [BEAT_W-1:0] pool_wr_data_o,
    output logic     [       5:0] pool_wr_count_o,
    output logic                  pool_wr_last_o,
    output logic                  pool_wr_error_o
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned LLR_SHIFT = $clog2(BEAT_LLRS);
  localparam int unsigned BEAT_SHIFT = $clog2(STRB_W);
  localparam int unsigned JOBS = 16;
  localparam int unsigned JOB_W = $clog2(JOBS);
  localparam int unsigned BURST_BEATS = AXI_MAX_BURST;
  localparam int unsigned OFFSET_W = $clog2(BURST_BEATS);
  localparam int unsigned BURST_W = OFFSET_W + 1;
  localparam int unsigned BLOCK_SHIFT = BEAT_SHIFT + OFFSET_W;
  localparam int unsigned BLOCK_W = ADDR_W - BLOCK_SHIFT;
  // two bursts above the bus limit keep the read engine fed at 400 cycles of latency
  localparam int unsigned BURST_DEPTH = AXI_OUTSTANDING + 2;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned MAX_REQ_BEATS = 4096;
  localparam logic signed [IN_LLR_W-1:0] IN_MAX = IN_LLR_W'(LLR_MAX);
  localparam logic signed [IN_LLR_W-1:0] IN_MIN = -IN_MAX;

  typedef struct packed {
    logic [JOB_W-1:0]   job;
    gdr_jid_t           jid;
    logic               final_burst;
    logic [COUNT_W-1:0] tail;
  } burst_info_t;

  typedef struct packed {
    gdr_jid_t           jid;
    logic [BEAT_W-1:0]  data;
    logic [COUNT_W-1:0] count;
    logic               last;
    logic               error;
  } pool_beat_t;

  // 8-bit host llr to the 6-bit channel format
  function automatic logic [LLR_W-1:0] saturate(input logic signed [IN_LLR_W-1:0] llr);
    if (llr > IN_MAX) begin
      return IN_MAX[LLR_W-1:0];
    end else if (llr < IN_MIN) begin
      return IN_MIN[LLR_W-1:0];
    end
    return llr[LLR_W-1:0];
  endfunction

  function automatic logic [JOB_W-1:0] one_hot_index(input logic [JOBS-1:0] one_hot);
    logic [JOB_W-1:0] index;
    index = '0;
    for (int j = 0; j < JOBS; j++) begin
      index |= one_hot[j] ? JOB_W'(j) : '0;
    end
    return index;
  endfunction

  logic                           live_q;

  // job table
  logic         [       JOBS-1:0] used_q;
  logic         [       JOBS-1:0] issuing_q;
  logic         [       JOBS-1:0] sparse_q;
  logic         [       JOBS-1:0] error_q;
  gdr_jid_t                       jid_q          [JOBS];
  logic         [    BLOCK_W-1:0] block_q        [JOBS];
  logic         [   OFFSET_W-1:0] offset_q       [JOBS];
  logic         [BUS_BEATS_W-1:0] left_q         [JOBS];
  logic         [    COUNT_W-1:0] tail_q         [JOBS];
  logic         [      JOB_W-1:0] ahead_q        [JOBS];

  // accept
  logic         [       JOBS-1:0] free;
  logic         [       JOBS-1:0] new_job;
  logic                           accept;
  gdr_jid_t                       req_jid;
  logic         [       JOBS-1:0] same_queue;
  logic         [        JOB_W:0] ahead_new;

  // burst pick
  logic         [    BURST_W-1:0] beats          [JOBS];
  logic         [       JOBS-1:0] final_burst;
  logic         [       JOBS-1:0] eligible;
  logic         [       JOBS-1:0] urgent;
  logic         [       JOBS-1:0] candidates;
  logic         [       JOBS-1:0] upper;
  logic         [       JOBS-1:0] first;
  logic         [       JOBS-1:0] grant;
  logic         [       JOBS-1:0] above_q;
  logic         [       JOBS-1:0] finish;
  logic         [       JOBS-1:0] behind;
  logic                           out_free;
  logic                           info_ready;
  logic                           issue;
  logic         [      JOB_W-1:0] grant_job;
  gdr_jid_t                       grant_jid;
  logic                           rd_req_valid_q;
  gdr_bus_req_t                   rd_req_q;

  // returned beats
  logic                           info_valid;
  burst_info_t                    info_in;
  burst_info_t                    info;
  logic                           data_fire;
  logic                           job_end;
  logic                           out_push_ready;
  pool_beat_t                     beat_in;
  pool_beat_t                     beat_out;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // accept a job into the lowest free entry
  assign free = ~used_q;
  assign new_job = free & (~free + 1'b1);
  assign req_ready_o = live_q && (free != '0);
  assign accept = req_valid_i && req_ready_o;
  assign req_jid = gdr_jid_t'(req_i.tag);

  // older jobs of the same queue that still have bursts to issue
  always_comb begin
    ahead_new = '0;
    for (int j = 0; j < JOBS; j++) begin
      same_queue[j] = issuing_q[j] && (jid_q[j].queue == req_jid.queue);
      ahead_new += (JOB_W + 1)'(same_queue[j] && !finish[j]);
    end
  end

  // burst of each job, up to the next 1 KiB boundary
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      logic [BURST_W-1:0] room;
      room = BURST_W'(BURST_BEATS) - BURST_W'(offset_q[j]);
      final_burst[j] = (left_q[j] <= BUS_BEATS_W'(room));
      beats[j] = final_burst[j] ? BURST_W'(left_q[j]) : room;
    end
  end

  // oldest job of each queue, sparse jobs first, then round robin over the entries
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      eligible[j] = issuing_q[j] && (ahead_q[j] == '0);
    end
  end

  assign urgent = eligible & sparse_q;
  assign candidates = (urgent != '0) ? urgent : eligible;
  assign upper = candidates & above_q;
  assign first = (upper != '0) ? upper : candidates;

  assign out_free = !rd_req_valid_q || rd_req_ready_i;
  assign issue = live_q && out_free && info_ready && (candidates != '0);
  assign grant = issue ? (first & (~first + 1'b1)) : '0;
  assign finish = grant & final_burst;
  assign grant_job = one_hot_index(grant);
  assign grant_jid = jid_q[grant_job];

  // jobs whose queue has just issued the last burst of an older job
  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      behind[j] = (finish != '0) && issuing_q[j] && !grant[j]
                  && (jid_q[j].queue == grant_jid.queue);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      issuing_q <= '0;
      sparse_q <= '0;
      error_q <= '0;
      above_q <= '0;
      for (int j = 0; j < JOBS; j++) begin
        jid_q[j] <= '0;
        left_q[j] <= '0;
        tail_q[j] <= '0;
        ahead_q[j] <= '0;
        offset_q[j] <= '0;
      end
    end else begin
      if (issue) begin
        above_q <= ~(grant | (grant - 1'b1));
      end

      for (int j = 0; j < JOBS; j++) begin
        if (grant[j]) begin
          left_q[j]   <= left_q[j] - BUS_BEATS_W'(beats[j]);
          offset_q[j] <= '0;
          if (final_burst[j]) begin
            issuing_q[j] <= 1'b0;
          end
        end

        if (behind[j]) begin
          ahead_q[j] <= ahead_q[j] - 1'b1;
        end

        if (data_fire && (info.job == JOB_W'(j))) begin
          if (job_end) begin
            used_q[j]  <= 1'b0;
            error_q[j] <= 1'b0;
          end else if (rd_data_i.error) begin
            error_q[j] <= 1'b1;
          end
        end

        if (accept && new_job[j]) begin
          used_q[j] <= 1'b1;
          issuing_q[j] <= 1'b1;
          sparse_q[j] <= req_i.addr[0];
          error_q[j] <= 1'b0;
          jid_q[j] <= req_jid;
          left_q[j] <= req_i.beats;
          offset_q[j] <= req_i.addr[BEAT_SHIFT+:OFFSET_W];
          ahead_q[j] <= JOB_W'(ahead_new);
          tail_q[j] <= (req_i.llrs[LLR_SHIFT-1:0] == '0) ? COUNT_W'(BEAT_LLRS)
                                                           : COUNT_W'(req_i.llrs[LLR_SHIFT-1:0]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < JOBS; j++) begin
      if (accept && new_job[j]) begin
        block_q[j] <= req_i.addr[ADDR_W-1:BLOCK_SHIFT];
      end else if (grant[j]) begin
        block_q[j] <= block_q[j] + 1'b1;
      end
    end
  end

  // one burst request in the output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_valid_q <= 1'b0;
      rd_req_q <= '0;
    end else if (issue) begin
      rd_req_valid_q <= 1'b1;
      rd_req_q.addr  <= {block_q[grant_job], offset_q[grant_job], BEAT_SHIFT'(0)};
      rd_req_q.beats <= BUS_BEATS_W'(beats[grant_job]);
      rd_req_q.llrs  <= '0;
      rd_req_q.tag   <= grant_jid;
    end else if (rd_req_ready_i) begin
      rd_req_valid_q <= 1'b0;
    end
  end

  assign rd_req_valid_o = rd_req_valid_q;
  assign rd_req_o = rd_req_q;

  // one entry per burst until its last beat returns
  assign info_in = '{
          job: grant_job,
          jid: grant_jid,
          final_burst: final_burst[grant_job],
          tail: tail_q[grant_job]
      };

  gdr_fifo #(
      .WIDTH($bits(burst_info_t)),
      .DEPTH(BURST_DEPTH)
  ) u_info (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(issue),
      .push_ready_o(info_ready),
      .push_data_i (info_in),
      .pop_valid_o (info_valid),
      .pop_ready_i (data_fire && rd_data_i.last),
      .pop_data_o  (info),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign job_end = rd_data_i.last && info.final_burst;

  // A read error is kept with the job, so every later beat and the final beat carry it even
  // when the failing burst was an earlier one.
  always_comb begin
    beat_in.jid   = info.jid;
    beat_in.last  = job_end;
    beat_in.error = rd_data_i.error || error_q[info.job];
    beat_in.count = job_end ? info.tail : COUNT_W'(BEAT_LLRS);
    for (int i = 0; i < BEAT_LLRS; i++) begin
      beat_in.data[i*LLR_W+:LLR_W] = saturate(rd_data_i.data[i*IN_LLR_W+:IN_LLR_W]);
    end
  end

  assign rd_data_ready_o = live_q && out_push_ready;
  assign data_fire = rd_data_valid_i && rd_data_ready_o;

  gdr_fifo #(
      .WIDTH($bits(pool_beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(data_fire),
      .push_ready_o(out_push_ready),
      .push_data_i (beat_in),
      .pop_valid_o (pool_wr_valid_o),
      .pop_ready_i (pool_wr_ready_i),
      .pop_data_o  (beat_out),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pool_wr_jid_o   = beat_out.jid;
  assign pool_wr_gen_o   = '0;
  assign pool_wr_data_o  = beat_out.data;
  assign pool_wr_count_o = beat_out.count;
  assign pool_wr_last_o  = beat_out.last;
  assign pool_wr_error_o = beat_out.error;

  `GDR_ASSERT_HOLD(req_hold, req_valid_i, req_ready_o, req_i)
  `GDR_ASSERT_HOLD(rd_req_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `GDR_ASSERT_HOLD(pool_hold, pool_wr_valid_o, pool_wr_ready_i, beat_out)
  `GDR_ASSERT(req_beats_legal,
              req_valid_i |-> ((req_i.beats != '0) && (32'(req_i.beats) <= MAX_REQ_BEATS)))
  `GDR_ASSERT(req_beats_match_llrs,
              req_valid_i |-> ((32'(req_i.llrs) + BEAT_LLRS - 1) >> LLR_SHIFT) == 32'(req_i.beats))
  `GDR_ASSERT(req_aligned, req_valid_i |-> (req_i.addr[BEAT_SHIFT-1:1] == '0))
  `GDR_ASSERT(data_expected, rd_data_valid_i |-> info_valid)
  `GDR_ASSERT(data_tag_matches, rd_data_valid_i |-> (rd_data_i.tag == info.jid))
  `GDR_ASSERT(grant_one_hot, $onehot0(grant))
  `GDR_ASSERT(grant_from_head, (grant & ~eligible) == '0)
`ifndef SYNTHESIS
  logic [JOBS-1:0] ahead_zero;
  logic [JOBS-1:0] jid_taken;

  always_comb begin
    for (int j = 0; j < JOBS; j++) begin
      ahead_zero[j] = (ahead_q[j] == '0);
      jid_taken[j]  = used_q[j] && (jid_q[j] == req_jid);
    end
  end

  `GDR_ASSERT(ahead_never_negative, (behind & ahead_zero) == '0)
  `GDR_ASSERT(jid_not_in_table, accept |-> (jid_taken == '0))
`endif

  `GDR_ASSERT_KNOWN(rd_req_valid_known, rd_req_valid_o)
  `GDR_ASSERT_KNOWN(pool_valid_known, pool_wr_valid_o)

endmodule
