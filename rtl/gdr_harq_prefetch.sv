`include "gdr_assert.svh"

module gdr_harq_prefetch
  import gdr_pkg::*;
#(
    parameter  int unsigned NUM_CTX = 16,
    parameter  int unsigned BUF_W   = 5,
    localparam int unsigned CTX_W   = $clog2(NUM_CTX)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [NUM_QUEUES-1:0] flush_active_i,

    // jobs in dispatch order
    input  logic             job_valid_i,
    output logic             job_ready_o,
    input  logic [CTX_W-1:0] job_ctx_i,

    input  gdr_jid_t                                          ctx_jid_i    [NUM_CTX],
    input  gdr_harq_act_e                                     ctx_act_i    [NUM_CTX],
    input  logic          [MAX_CB_PAGES-1:0][HARQ_PAGE_W-1:0] ctx_page_i   [NUM_CTX],
    input  logic          [     NUM_CTX-1:0]                  ctx_dropped_i,
    output logic          [       CTX_W-1:0]                  wait_ctx_o,
    input  logic                                              wait_i,

    output logic                    lookup_valid_o,
    output logic [       CTX_W-1:0] lookup_ctx_o,
    input  logic                    lookup_ready_i,
    input  logic                    lookup_done_i,
    input  logic [MAX_CB_PAGES-1:0] lookup_written_i,

    output logic                          pf_hdr_valid_o,
    input  logic                          pf_hdr_ready_i,
    output gdr_harq_pf_hdr_t              pf_hdr_o,
    output logic                          pf_data_valid_o,
    input  logic                          pf_data_ready_i,
    output logic             [DATA_W-1:0] pf_data_o,

    output logic          hm_rd_req_valid_o,
    input  logic          hm_rd_req_ready_i,
    output gdr_hm_req_t   hm_rd_req_o,
    input  logic          hm_rd_data_valid_i,
    output logic          hm_rd_data_ready_o,
    input  gdr_hm_rdata_t hm_rd_data_i,

    // prefetch buffer: reads ahead of dispatch and the data of bound jobs
    input  logic                    ahead_rd_valid_i,
    output logic                    ahead_rd_ready_o,
    input  logic [ HARQ_PAGE_W-1:0] ahead_rd_page_i,
    input  logic [       BUF_W-1:0] ahead_rd_buf_i,
    output logic                    ahead_ret_valid_o,
    output logic [       BUF_W-1:0] ahead_ret_buf_o,
    input  logic                    ahead_bound_i,
    input  logic [MAX_CB_PAGES-1:0] ahead_written_i,
    output logic                    ahead_take_o,
    output logic                    ahead_drop_o,
    input  logic                    ahead_data_valid_i,
    output logic                    ahead_data_ready_o,
    input  logic [      DATA_W-1:0] ahead_data_i,
    input  logic                    ahead_data_error_i,
    input  logic                    ahead_data_last_i,

    output logic [NUM_CTX-1:0] done_o,
    output logic [NUM_CTX-1:0] error_o
);

  localparam int unsigned TRACK_DEPTH = 16;

  localparam int unsigned DIRECT_W = $clog2(TRACK_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOOKUP,
    ST_LOOKUP_WAIT,
    ST_HDR,
    ST_READ,
    ST_BUFFER,
    ST_STREAM
  } state_e;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             job_last;
    logic             ahead;
    logic [BUF_W-1:0] buffer;
  } track_t;

  state_e state_q, state_d;
  logic [MAX_CB_PAGES-1:0] remaining_q, remaining_d;
  gdr_harq_pf_hdr_t hdr_q, hdr_d;
  logic buffered_q, buffered_d;
  logic [DIRECT_W-1:0] direct_q;

  logic [CTX_W-1:0] ctx;
  logic combine;
  logic [CB_PAGE_W-1:0] next_slot;
  logic [MAX_CB_PAGES-1:0] after_next;
  logic track_push;
  logic track_ready;
  track_t track_in;
  logic track_valid;
  track_t track_out;
  logic data_fire;
  logic own_rd;
  logic load;
  logic req_valid_q;
  gdr_hm_req_t req_q;
  logic ahead_rd;
  logic direct_word;
  logic direct_push;
  logic direct_pop;
  logic stream_fire;

  assign ctx = job_ctx_i;
  assign wait_ctx_o = ctx;
  assign lookup_ctx_o = ctx;
  assign combine = (ctx_act_i[ctx] == HARQ_COMBINE) && !ctx_dropped_i[ctx]
                && !flush_active_i[ctx_jid_i[ctx].queue];

  // lowest written page still to read
  always_comb begin
    next_slot = '0;
    for (int slot = MAX_CB_PAGES - 1; slot >= 0; slot--) begin
      if (remaining_q[slot]) begin
        next_slot = CB_PAGE_W'(slot);
      end
    end
    after_next = remaining_q;
    after_next[next_slot] = 1'b0;
  end

  always_comb begin
    state_d = state_q;
    remaining_d = remaining_q;
    hdr_d = hdr_q;
    job_ready_o = 1'b0;
    lookup_valid_o = 1'b0;
    own_rd = 1'b0;
    buffered_d = buffered_q;
    ahead_take_o = 1'b0;
    ahead_drop_o = 1'b0;
    done_o = '0;

    unique case (state_q)
      // an older write-back of the same code block must be acknowledged first
      ST_IDLE: begin
        if (job_valid_i && !wait_i) begin
          hdr_d.jid = ctx_jid_i[ctx];
          hdr_d.written = '0;
          buffered_d = 1'b0;
          // a bound entry that cannot be used is given up before the header
          ahead_drop_o = ahead_bound_i && !combine;
          if (combine && ahead_bound_i) begin
            hdr_d.written = ahead_written_i;
            buffered_d = 1'b1;
            state_d = ST_HDR;
          end else begin
            state_d = combine ? ST_LOOKUP : ST_HDR;
          end
        end
      end

      ST_LOOKUP: begin
        lookup_valid_o = 1'b1;
        if (lookup_ready_i) begin
          state_d = ST_LOOKUP_WAIT;
        end
      end

      ST_LOOKUP_WAIT: begin
        if (lookup_done_i) begin
          hdr_d.written = lookup_written_i;
          state_d = ST_HDR;
        end
      end

      ST_HDR: begin
        if (pf_hdr_ready_i) begin
          remaining_d = hdr_q.written;
          if (hdr_q.written == '0) begin
            done_o[ctx] = 1'b1;
            job_ready_o = 1'b1;
            state_d = ST_IDLE;
          end else begin
            state_d = buffered_q ? ST_BUFFER : ST_READ;
          end
        end
      end

      // one request per written page, in page order
      ST_READ: begin
        own_rd = 1'b1;
        if (load) begin
          remaining_d = after_next;
          if (after_next == '0) begin
            job_ready_o = 1'b1;
            state_d = ST_IDLE;
          end
        end
      end

      // buffered words follow the card-memory words of earlier jobs
      ST_BUFFER: begin
        if (direct_q == '0) begin
          ahead_take_o = 1'b1;
          state_d = ST_STREAM;
        end
      end

      ST_STREAM: begin
        if (stream_fire && ahead_data_last_i) begin
          done_o[ctx] = 1'b1;
          job_ready_o = 1'b1;
          state_d = ST_IDLE;
        end
      end

      default: begin
        state_d = ST_IDLE;
      end
    endcase

    if (data_fire && hm_rd_data_i.last && track_out.job_last && !track_out.ahead) begin
      done_o[track_out.ctx] = 1'b1;
    end
  end

  assign pf_hdr_valid_o = (state_q == ST_HDR);
  assign pf_hdr_o = hdr_q;
  // reads of dispatched jobs go ahead of reads ahead of dispatch; the request register keeps
  // a request stable at the back end even when the prefetch buffer withdraws its own
  assign ahead_rd = !own_rd && ahead_rd_valid_i;
  assign load = (!req_valid_q || hm_rd_req_ready_i) && track_ready && (own_rd || ahead_rd);
  assign ahead_rd_ready_o = load && !own_rd;
  assign track_push = load;
  assign hm_rd_req_valid_o = req_valid_q;
  assign hm_rd_req_o = req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (hm_rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q <= '{
          addr: {own_rd ? ctx_page_i[ctx][next_slot] : ahead_rd_page_i, 6'd0},
          words: 7'(HARQ_PAGE_WORDS)
      };
    end
  end
  assign track_in = '{
          ctx: ctx,
          job_last: (after_next == '0),
          ahead: !own_rd,
          buffer: ahead_rd_buf_i
      };

  // pages in flight at the back end
  gdr_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(track_push),
      .push_ready_o(track_ready),
      .push_data_i (track_in),
      .pop_valid_o (track_valid),
      .pop_ready_i (data_fire && hm_rd_data_i.last),
      .pop_data_o  (track_out),
      // occupancy is not needed here
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // words of dispatched jobs go straight to the front end, words read ahead into the buffer
  assign direct_word = hm_rd_data_valid_i && !track_out.ahead;
  assign ahead_ret_valid_o = hm_rd_data_valid_i && track_out.ahead;
  assign ahead_ret_buf_o = track_out.buffer;
  assign pf_data_valid_o = (state_q == ST_STREAM) ? ahead_data_valid_i : direct_word;
  // a failed read carries no soft bits, and the unused top bits of a word are never passed on
  assign pf_data_o = (state_q == ST_STREAM) ? ahead_data_i
                   : hm_rd_data_i.error ? '0
                   : {{(DATA_W - HARQ_WORD_LLRS * LLR_W) {1'b0}},
                      hm_rd_data_i.data[HARQ_WORD_LLRS*LLR_W-1:0]};
  // the track FIFO is not reset, so its head is read only while it holds an entry
  assign hm_rd_data_ready_o = (track_valid && track_out.ahead)
      || ((state_q != ST_STREAM) && pf_data_ready_i);
  assign data_fire = hm_rd_data_valid_i && hm_rd_data_ready_o;
  assign ahead_data_ready_o = (state_q == ST_STREAM) && pf_data_ready_i;
  assign stream_fire = ahead_data_valid_i && ahead_data_ready_o;

  // pages of dispatched jobs still coming from the back end
  assign direct_push = track_push && own_rd;
  assign direct_pop = data_fire && hm_rd_data_i.last && !track_out.ahead;

  always_comb begin
    error_o = '0;
    if (data_fire && !track_out.ahead && hm_rd_data_i.error) begin
      error_o[track_out.ctx] = 1'b1;
    end
    if (stream_fire && ahead_data_error_i) begin
      error_o[ctx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      remaining_q <= '0;
      hdr_q <= '0;
      buffered_q <= 1'b0;
      direct_q <= '0;
    end else begin
      state_q <= state_d;
      remaining_q <= remaining_d;
      hdr_q <= hdr_d;
      buffered_q <= buffered_d;
      direct_q <= direct_q + DIRECT_W'(direct_push) - DIRECT_W'(direct_pop);
    end
  end

  `GDR_ASSERT_HOLD(hdr_hold, pf_hdr_valid_o, pf_hdr_ready_i, pf_hdr_o)
  `GDR_ASSERT_HOLD(rd_req_hold, hm_rd_req_valid_o, hm_rd_req_ready_i, hm_rd_req_o)
  `GDR_ASSERT(no_direct_words_in_stream, (state_q == ST_STREAM) |-> !direct_word)
  `GDR_ASSERT(stream_data_in_stream, ahead_data_valid_i |-> (state_q == ST_STREAM))
  `GDR_ASSERT(take_buffered_only, ahead_take_o |-> (buffered_q && ahead_bound_i))
  `GDR_ASSERT(direct_bounded, 32'(direct_q) <= TRACK_DEPTH)
  `GDR_ASSERT(data_expected, hm_rd_data_valid_i |-> track_valid)
  `GDR_ASSERT(job_present, (state_q != ST_IDLE) |-> job_valid_i)
  `GDR_ASSERT_KNOWN(hdr_valid_known, pf_hdr_valid_o)
  `GDR_ASSERT_KNOWN(data_valid_known, pf_data_valid_o)

endmodule
