`include "gdr_assert.svh"

module gdr_queue_mgr
  import gdr_pkg::*;
#(
    parameter bit INLINE = 1'b0
) (
    input logic           clk_i,
    // the assertion macros sample rst_ni in disable iff, which verilator counts as a sync use
    /* verilator lint_off SYNCASYNCNET */
    input logic           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdr_queue_cfg_t queue_cfg_i[NUM_QUEUES],

    // register events
    input  logic                               doorbell_valid_i,
    input  logic              [   QUEUE_W-1:0] doorbell_queue_i,
    input  logic              [          15:0] doorbell_index_i,
    input  logic                               cpl_ci_valid_i,
    input  logic              [   QUEUE_W-1:0] cpl_ci_queue_i,
    input  logic              [          15:0] cpl_ci_index_i,
    input  logic              [NUM_QUEUES-1:0] flush_req_i,
    input  logic                               win_req_valid_i,
    output logic                               win_req_ready_o,
    input  logic                               win_req_write_i,
    input  logic              [REG_ADDR_W-1:0] win_req_addr_i,
    input  logic              [REG_DATA_W-1:0] win_req_wdata_i,
    output logic                               win_rsp_valid_o,
    output logic              [REG_DATA_W-1:0] win_rsp_rdata_o,
    output gdr_queue_status_t                  queue_status_o  [NUM_QUEUES],

    // descriptor fetch (LA)
    output logic         desc_rd_req_valid_o,
    input  logic         desc_rd_req_ready_i,
    output gdr_bus_req_t desc_rd_req_o,
    input  logic         desc_rd_data_valid_i,
    output logic         desc_rd_data_ready_o,
    input  gdr_rd_data_t desc_rd_data_i,

    // completion write (LA)
    output logic         cpl_wr_req_valid_o,
    input  logic         cpl_wr_req_ready_i,
    output gdr_bus_req_t cpl_wr_req_o,
    output logic         cpl_wr_data_valid_o,
    input  logic         cpl_wr_data_ready_i,
    output gdr_wr_data_t cpl_wr_data_o,
    input  logic         cpl_wr_rsp_valid_i,
    input  gdr_wr_rsp_t  cpl_wr_rsp_i,

    // descriptors to the parser
    output logic      desc_valid_o,
    input  logic      desc_ready_i,
    output gdr_jid_t  desc_jid_o,
    output gdr_desc_t desc_o,
    output logic      desc_error_o,

    // completions from the output packer
    input  logic     cpl_valid_i,
    output logic     cpl_ready_o,
    input  gdr_cpl_t cpl_i,

    // posted-slot lookup (IN)
    input  logic [QUEUE_W-1:0] slot_lookup_queue_i,
    input  logic [ SLOT_W-1:0] slot_lookup_slot_i,
    output logic               slot_lookup_posted_o,
    output logic [  GEN_W-1:0] slot_lookup_gen_o,

    // flush and interrupts
    input  logic [NUM_QUEUES-1:0] harq_idle_i,
    output logic [NUM_QUEUES-1:0] flush_active_o,
    output logic [NUM_QUEUES-1:0] flush_free_o,
    output logic [NUM_QUEUES-1:0] irq_status_o,
    output logic [NUM_QUEUES-1:0] irq_o,

    // errors that no completion carries
    output logic [NUM_QUEUES-1:0] err_cpl_wr_o,
    output logic [NUM_QUEUES-1:0] err_desc_rd_o,
    input  logic [NUM_QUEUES-1:0] err_irq_i
);

  localparam int unsigned OUT_W = 6;
  localparam logic [OUT_W-1:0] MAX_OUTSTANDING = OUT_W'(RING_SLOTS);
  localparam int unsigned CPL_HALF = CPL_BYTES;

  // ring indices and counts
  logic        [          15:0] desc_pi_q          [NUM_QUEUES];
  logic        [          15:0] desc_ci_q          [NUM_QUEUES];
  logic        [          15:0] cpl_pi_q           [NUM_QUEUES];
  logic        [          15:0] cpl_ci_q           [NUM_QUEUES];
  logic        [          15:0] cpl_issue_q        [NUM_QUEUES];
  logic        [          15:0] done_index_q       [NUM_QUEUES];
  logic        [     OUT_W-1:0] outstanding_q      [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] flushing_q;
  logic        [NUM_QUEUES-1:0] flush_done_q;
  logic        [NUM_QUEUES-1:0] flush_free_q;

  // statistics
  logic        [          31:0] completed_q        [NUM_QUEUES];
  logic        [          31:0] errors_q           [NUM_QUEUES];
  logic        [          31:0] not_stored_q       [NUM_QUEUES];
  logic        [          31:0] cycles_q           [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] completed_carry_q;
  logic        [NUM_QUEUES-1:0] errors_carry_q;
  logic        [NUM_QUEUES-1:0] not_stored_carry_q;

  // fetch permission
  logic        [NUM_QUEUES-1:0] allow_q;
  logic        [           2:0] limit_q            [NUM_QUEUES];
  logic        [NUM_QUEUES-1:0] block;
  logic                         fetch_valid;
  logic        [   QUEUE_W-1:0] fetch_queue;
  logic        [           2:0] fetch_count;

  // doorbell event toward the posted slots
  logic                         db_valid_q;
  logic        [   QUEUE_W-1:0] db_queue_q;
  logic        [          15:0] db_from_q;
  logic        [          15:0] db_to_q;

  // completion stage one
  logic                         cpl_accept;
  logic                         c1_valid_q;
  logic                         c1_advance;
  logic        [   QUEUE_W-1:0] c1_queue_q;
  logic        [     CPL_W-1:0] c1_raw_q;
  logic        [          15:0] c1_pos_q;
  logic        [    SLOT_W-1:0] c1_desc_slot_q;
  gdr_status_e                  c1_status_q;
  logic                         c1_stored_q;
  logic        [   CYCLE_W-1:0] c1_cycles_q;

  // completions written into the ring
  logic                         written_valid;
  logic        [   QUEUE_W-1:0] written_queue;
  logic                         written_error;

  logic        [NUM_QUEUES-1:0] cpl_irq;

  // ring reads (IN)
  logic                         ring_rd_valid;
  logic                         ring_rd_ready;
  logic        [   QUEUE_W-1:0] ring_rd_queue;
  logic        [    SLOT_W-1:0] ring_rd_slot;
  logic        [    DESC_W-1:0] ring_rd_data;

  function automatic logic [2:0] sat_four(input logic [16:0] value);
    return (value >= 17'd4) ? 3'd4 : value[2:0];
  endfunction

  // queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        desc_pi_q[q] <= '0;
        desc_ci_q[q] <= '0;
        cpl_pi_q[q] <= '0;
        cpl_ci_q[q] <= '0;
        cpl_issue_q[q] <= '0;
        done_index_q[q] <= '0;
        outstanding_q[q] <= '0;
      end
      flushing_q   <= '0;
      flush_done_q <= '0;
      flush_free_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [15:0] pi_next;
        logic fetched;
        logic written;
        logic accepted;

        pi_next = desc_pi_q[q];
        if (doorbell_valid_i && (doorbell_queue_i == QUEUE_W'(q))) begin
          pi_next = doorbell_index_i;
        end
        desc_pi_q[q] <= pi_next;

        fetched  = fetch_valid && (fetch_queue == QUEUE_W'(q));
        written  = written_valid && (written_queue == QUEUE_W'(q));
        accepted = cpl_accept && (cpl_i.queue == QUEUE_W'(q));

        // a flush drops every posted descriptor that was not fetched
        if (flushing_q[q] || flush_req_i[q]) begin
          desc_ci_q[q] <= pi_next;
        end else if (fetched) begin
          desc_ci_q[q] <= desc_ci_q[q] + 16'(fetch_count);
        end

        outstanding_q[q] <= outstanding_q[q] + (fetched ? OUT_W'(fetch_count) : '0) -
            OUT_W'(written);
        if (written) begin
          cpl_pi_q[q] <= cpl_pi_q[q] + 1'b1;
        end
        if (accepted) begin
          cpl_issue_q[q] <= cpl_issue_q[q] + 1'b1;
        end
        if (cpl_ci_valid_i && (cpl_ci_queue_i == QUEUE_W'(q))) begin
          cpl_ci_q[q] <= cpl_ci_index_i;
        end

        // the consumer index still follows a doorbell in the flush-free cycle
        if (accepted) begin
          done_index_q[q] <= done_index_q[q] + 1'b1;
        end else if (flush_free_q[q] && !flush_req_i[q]) begin
          done_index_q[q] <= pi_next;
        end

        // flush: wait for every fetched job and the harq manager, then free
        flush_free_q[q] <= 1'b0;
        if (flush_req_i[q]) begin
          flushing_q[q]   <= 1'b1;
          flush_done_q[q] <= 1'b0;
        end else if (flush_free_q[q]) begin
          flushing_q[q]   <= 1'b0;
          flush_done_q[q] <= 1'b1;
        end else if (flushing_q[q] && (outstanding_q[q] == '0) && harq_idle_i[q]) begin
          flush_free_q[q] <= 1'b1;
        end
      end
    end
  end

  assign flush_active_o = flushing_q;
  assign flush_free_o = flush_free_q;
  assign block = flush_req_i | flushing_q;

  // fetch permission, one cycle old by design
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allow_q <= '0;
      for (int q = 0; q < NUM_QUEUES; q++) begin
        limit_q[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic [16:0] cpl_size;
        logic [16:0] cpl_used;
        logic [16:0] desc_size;
        logic [15:0] desc_mask;
        logic [16:0] waiting;
        logic [16:0] to_wrap;
        logic [ 2:0] limit;
        logic [ 4:0] desc_log2;
        logic [ 4:0] cpl_log2;

        desc_log2 = (queue_cfg_i[q].desc_ring_log2 > 5'd16) ? 5'd16 : queue_cfg_i[q].desc_ring_log2;
        cpl_log2 = (queue_cfg_i[q].cpl_ring_log2 > 5'd16) ? 5'd16 : queue_cfg_i[q].cpl_ring_log2;
        if (INLINE) begin
          desc_log2 = 5'(SLOT_W);
          cpl_log2  = 5'(SLOT_W);
        end
        // A ring of 2^16 entries is filled to one entry less, because the 16-bit indices of a
        // full ring would read as empty and the next entry would overwrite an unconsumed one.
        cpl_size = (17'd1 << cpl_log2) - 17'(cpl_log2 == 5'd16);
        desc_size = 17'd1 << desc_log2;
        desc_mask = 16'(desc_size - 1'b1);
        cpl_used = 17'(cpl_pi_q[q] - cpl_ci_q[q]) + 17'(outstanding_q[q]);
        waiting = 17'(desc_pi_q[q] - desc_ci_q[q]);
        to_wrap = desc_size - 17'(desc_ci_q[q] & desc_mask);

        limit = sat_four(waiting);
        if (sat_four(17'(MAX_OUTSTANDING - outstanding_q[q])) < limit) begin
          limit = sat_four(17'(MAX_OUTSTANDING - outstanding_q[q]));
        end
        if ((cpl_used < cpl_size) && (sat_four(cpl_size - cpl_used) < limit)) begin
          limit = sat_four(cpl_size - cpl_used);
        end
        if (sat_four(to_wrap) < limit) begin
          limit = sat_four(to_wrap);
        end
        limit_q[q] <= limit;
        allow_q[q] <= queue_cfg_i[q].enable && !flushing_q[q] && (waiting != '0) &&
            (outstanding_q[q] < MAX_OUTSTANDING) && (cpl_used < cpl_size);
      end
    end
  end

  // descriptor fetch and buffer
  gdr_queue_fetch #(
      .INLINE(INLINE)
  ) u_fetch (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .allow_i             (allow_q),
      .block_i             (block),
      .limit_i             (limit_q),
      .desc_ci_i           (desc_ci_q),
      .queue_cfg_i         (queue_cfg_i),
      .fetch_valid_o       (fetch_valid),
      .fetch_queue_o       (fetch_queue),
      .fetch_count_o       (fetch_count),
      .desc_rd_req_valid_o (desc_rd_req_valid_o),
      .desc_rd_req_ready_i (desc_rd_req_ready_i),
      .desc_rd_req_o       (desc_rd_req_o),
      .desc_rd_data_valid_i(desc_rd_data_valid_i),
      .desc_rd_data_ready_o(desc_rd_data_ready_o),
      .desc_rd_data_i      (desc_rd_data_i),
      .ring_rd_valid_o     (ring_rd_valid),
      .ring_rd_ready_i     (ring_rd_ready),
      .ring_rd_queue_o     (ring_rd_queue),
      .ring_rd_slot_o      (ring_rd_slot),
      .ring_rd_data_i      (ring_rd_data),
      .desc_valid_o        (desc_valid_o),
      .desc_ready_i        (desc_ready_i),
      .desc_jid_o          (desc_jid_o),
      .desc_o              (desc_o),
      .desc_error_o        (desc_error_o)
  );

  // doorbells reach the posted slots one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      db_valid_q <= 1'b0;
      db_queue_q <= '0;
      db_from_q <= '0;
      db_to_q <= '0;
    end else begin
      db_valid_q <= doorbell_valid_i && !flush_req_i[doorbell_queue_i] &&
          !flushing_q[doorbell_queue_i];
      if (doorbell_valid_i) begin
        db_queue_q <= doorbell_queue_i;
        db_from_q <= desc_pi_q[doorbell_queue_i];
        db_to_q <= doorbell_index_i;
      end
    end
  end

  // completion acceptance: ring index and ring position are assigned here
  assign cpl_accept  = cpl_valid_i && cpl_ready_o;
  assign cpl_ready_o = !c1_valid_q || c1_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c1_valid_q <= 1'b0;
      c1_queue_q <= '0;
      c1_raw_q <= '0;
      c1_pos_q <= '0;
      c1_desc_slot_q <= '0;
      c1_status_q <= ST_OK;
      c1_stored_q <= 1'b0;
      c1_cycles_q <= '0;
    end else begin
      if (cpl_accept) begin
        gdr_cpl_t entry;
        entry = cpl_i;
        entry.ring_index = done_index_q[cpl_i.queue];
        c1_valid_q <= 1'b1;
        c1_queue_q <= cpl_i.queue;
        c1_raw_q <= gdr_cpl_pack(entry);
        c1_pos_q <= cpl_issue_q[cpl_i.queue];
        c1_desc_slot_q <= done_index_q[cpl_i.queue][SLOT_W-1:0];
        c1_status_q <= cpl_i.status;
        c1_stored_q <= cpl_i.harq_stored;
        c1_cycles_q <= cpl_i.cycles;
      end else if (c1_advance) begin
        c1_valid_q <= 1'b0;
      end
    end
  end

  // statistics
  function automatic logic [31:0] split_increment(input logic [31:0] value, input logic carry);
    return {value[31:16] + 16'(carry), value[15:0] + 1'b1};
  endfunction

  // the event counters are split in halves, and a flag set while the low half is all ones
  // carries into the upper half. Synthesis folds an enable into the carry chain, and these
  // enables arrive late from the completion write path, so no chain is longer than 16 bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        completed_q[q] <= '0;
        errors_q[q] <= '0;
        not_stored_q[q] <= '0;
        cycles_q[q] <= '0;
      end
      completed_carry_q <= '0;
      errors_carry_q <= '0;
      not_stored_carry_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUEUES; q++) begin
        logic counted;
        logic wr_failed;
        logic cpl_failed;
        logic errors_step;
        counted    = c1_valid_q && c1_advance && (c1_queue_q == QUEUE_W'(q));
        wr_failed  = written_valid && written_error && (written_queue == QUEUE_W'(q));
        cpl_failed = counted && (c1_status_q != ST_OK);
        if (counted) begin
          completed_q[q] <= split_increment(completed_q[q], completed_carry_q[q]);
          completed_carry_q[q] <= completed_q[q][15:0] == 16'hfffe;
          cycles_q[q] <= cycles_q[q] + 32'(c1_cycles_q);
          if ((c1_status_q == ST_OK) && !c1_stored_q) begin
            not_stored_q[q] <= split_increment(not_stored_q[q], not_stored_carry_q[q]);
            not_stored_carry_q[q] <= not_stored_q[q][15:0] == 16'hfffe;
          end
        end

        // errors count by 0, 1 or 2, so their flag covers bits 15:1 and bit 0 is kept apart
        errors_q[q][0] <= errors_q[q][0] ^ cpl_failed ^ wr_failed;
        errors_step = (cpl_failed && wr_failed) || ((cpl_failed ^ wr_failed) && errors_q[q][0]);
        if (errors_step) begin
          errors_q[q][31:1] <= {
            errors_q[q][31:16] + 16'(errors_carry_q[q]), errors_q[q][15:1] + 1'b1
          };
          errors_carry_q[q] <= errors_q[q][15:1] == 15'h7ffe;
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_stat_carry
    `GDR_ASSERT(completed_carry, completed_carry_q[q] == (completed_q[q][15:0] == 16'hffff))
    `GDR_ASSERT(not_stored_carry, not_stored_carry_q[q] == (not_stored_q[q][15:0] == 16'hffff))
    `GDR_ASSERT(errors_carry, errors_carry_q[q] == (errors_q[q][15:1] == 15'h7fff))
  end

  if (INLINE) begin : g_inline
    // completions go straight into the on-chip ring
    assign c1_advance = 1'b1;
    assign written_valid = c1_valid_q;
    assign written_queue = c1_queue_q;
    assign written_error = 1'b0;

    gdr_queue_ring u_ring (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .win_req_valid_i   (win_req_valid_i),
        .win_req_ready_o   (win_req_ready_o),
        .win_req_write_i   (win_req_write_i),
        .win_req_addr_i    (win_req_addr_i),
        .win_req_wdata_i   (win_req_wdata_i),
        .win_rsp_valid_o   (win_rsp_valid_o),
        .win_rsp_rdata_o   (win_rsp_rdata_o),
        .rd_valid_i        (ring_rd_valid),
        .rd_ready_o        (ring_rd_ready),
        .rd_queue_i        (ring_rd_queue),
        .rd_slot_i         (ring_rd_slot),
        .rd_data_o         (ring_rd_data),
        .cpl_wr_valid_i    (c1_valid_q),
        .cpl_wr_queue_i    (c1_queue_q),
        .cpl_wr_slot_i     (c1_pos_q[SLOT_W-1:0]),
        .cpl_wr_desc_slot_i(c1_desc_slot_q),
        .cpl_wr_data_i     (c1_raw_q),
        .doorbell_valid_i  (db_valid_q),
        .doorbell_queue_i  (db_queue_q),
        .doorbell_from_i   (db_from_q),
        .doorbell_to_i     (db_to_q),
        .flushing_i        (flushing_q),
        .lookup_queue_i    (slot_lookup_queue_i),
        .lookup_slot_i     (slot_lookup_slot_i),
        .lookup_posted_o   (slot_lookup_posted_o),
        .lookup_gen_o      (slot_lookup_gen_o)
    );

    assign cpl_wr_req_valid_o = 1'b0;
    assign cpl_wr_req_o = '0;
    assign cpl_wr_data_valid_o = 1'b0;
    assign cpl_wr_data_o = '0;

    // host-memory ports stay idle in this build
    logic unused_host;
    assign unused_host = ^{cpl_wr_req_ready_i, cpl_wr_data_ready_i, cpl_wr_rsp_valid_i,
                           cpl_wr_rsp_i, c1_pos_q[15:SLOT_W]};
  end else begin : g_host
    // completion write: low address half, then request and data
    logic                       c2_valid_q;
    logic         [QUEUE_W-1:0] c2_queue_q;
    logic         [ SLOT_W-1:0] c2_slot_q;
    logic                       c2_upper_q;
    logic         [  CPL_W-1:0] c2_raw_q;
    logic         [       32:0] c2_sum_q;
    logic         [       31:0] c2_base_hi_q;
    logic                       req_pend_q;
    logic                       data_pend_q;
    gdr_bus_req_t               req_q;
    gdr_wr_data_t               data_q;
    logic                       c3_free;
    logic                       c2_advance;
    gdr_jid_t                   rsp_jid;

    assign c3_free = (!req_pend_q || cpl_wr_req_ready_i) && (!data_pend_q || cpl_wr_data_ready_i);
    assign c2_advance = c2_valid_q && c3_free;
    assign c1_advance = !c2_valid_q || c2_advance;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        c2_valid_q <= 1'b0;
        c2_queue_q <= '0;
        c2_slot_q <= '0;
        c2_upper_q <= 1'b0;
        c2_raw_q <= '0;
        c2_sum_q <= '0;
        c2_base_hi_q <= '0;
        req_pend_q <= 1'b0;
        data_pend_q <= 1'b0;
        req_q <= '0;
        data_q <= '0;
      end else begin
        if (c1_valid_q && c1_advance) begin
          logic [ 4:0] log2;
          logic [15:0] mask;
          log2 = queue_cfg_i[c1_queue_q].cpl_ring_log2;
          mask = (log2 >= 5'd16) ? 16'hffff : ((16'd1 << log2[3:0]) - 1'b1);
          c2_valid_q <= 1'b1;
          c2_queue_q <= c1_queue_q;
          c2_slot_q <= c1_pos_q[SLOT_W-1:0];
          c2_upper_q <= c1_pos_q[0] && mask[0];
          c2_raw_q <= c1_raw_q;
          c2_sum_q <= {1'b0, queue_cfg_i[c1_queue_q].cpl_base[31:5], 5'd0} +
              33'({c1_pos_q & mask, 4'd0} & 20'hfffe0);
          c2_base_hi_q <= queue_cfg_i[c1_queue_q].cpl_base[63:32];
        end else if (c2_advance) begin
          c2_valid_q <= 1'b0;
        end

        if (c2_advance) begin
          req_pend_q <= 1'b1;
          data_pend_q <= 1'b1;
          req_q.addr <= {c2_base_hi_q + 32'(c2_sum_q[32]), c2_sum_q[31:0]};
          req_q.beats <= BUS_BEATS_W'(1);
          req_q.llrs <= '0;
          req_q.tag <= {c2_queue_q, c2_slot_q};
          data_q.data <= c2_upper_q ? {c2_raw_q, (DATA_W - CPL_W)'(0)} :
              {(DATA_W - CPL_W)'(0), c2_raw_q};
          data_q.strb <= c2_upper_q ? {{CPL_HALF{1'b1}}, {CPL_HALF{1'b0}}} :
              {{CPL_HALF{1'b0}}, {CPL_HALF{1'b1}}};
          data_q.last <= 1'b1;
        end else begin
          if (cpl_wr_req_ready_i) begin
            req_pend_q <= 1'b0;
          end
          if (cpl_wr_data_ready_i) begin
            data_pend_q <= 1'b0;
          end
        end
      end
    end

    assign cpl_wr_req_valid_o = req_pend_q;
    assign cpl_wr_req_o = req_q;
    assign cpl_wr_data_valid_o = data_pend_q;
    assign cpl_wr_data_o = data_q;

    // the entry counts as written when its response returns
    assign rsp_jid = gdr_jid_t'(cpl_wr_rsp_i.tag);
    assign written_valid = cpl_wr_rsp_valid_i;
    assign written_queue = rsp_jid.queue;
    assign written_error = cpl_wr_rsp_i.error;

    assign win_req_ready_o = 1'b1;
    assign win_rsp_valid_o = 1'b0;
    assign win_rsp_rdata_o = '0;
    assign slot_lookup_posted_o = 1'b0;
    assign slot_lookup_gen_o = '0;
    assign ring_rd_ready = 1'b0;
    assign ring_rd_data = '0;

    // on-chip ring signals stay idle in this build
    logic unused_ring;
    assign unused_ring = ^{win_req_write_i, win_req_addr_i, win_req_wdata_i, slot_lookup_queue_i,
                           slot_lookup_slot_i, db_valid_q, db_queue_q, db_from_q, db_to_q,
                           c1_desc_slot_q, ring_rd_valid, ring_rd_queue, ring_rd_slot,
                           rsp_jid.slot};

    `GDR_ASSERT_HOLD(cpl_req_hold, cpl_wr_req_valid_o, cpl_wr_req_ready_i, cpl_wr_req_o)
    `GDR_ASSERT_HOLD(cpl_data_hold, cpl_wr_data_valid_o, cpl_wr_data_ready_i, cpl_wr_data_o)
    `GDR_ASSERT(rsp_for_issued,
                cpl_wr_rsp_valid_i |-> (cpl_issue_q[rsp_jid.queue] != cpl_pi_q[rsp_jid.queue]))
    `GDR_ASSERT(no_window_in_host_build, !win_req_valid_i)
  end

  // interrupt coalescing; the error interrupt shares the queue's line
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_irq
    gdr_irq_coalesce u_irq (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .cpl_pi_i   (cpl_pi_q[q]),
        .cpl_ci_i   (cpl_ci_q[q]),
        .irq_count_i(queue_cfg_i[q].irq_count),
        .irq_timer_i(queue_cfg_i[q].irq_timer),
        .irq_o      (cpl_irq[q])
    );
  end

  assign irq_o = cpl_irq | err_irq_i;
  assign irq_status_o = irq_o;

  // error events
  always_comb begin
    err_cpl_wr_o  = '0;
    err_desc_rd_o = '0;
    if (written_valid && written_error) begin
      err_cpl_wr_o[written_queue] = 1'b1;
    end
    if (desc_valid_o && desc_ready_i && desc_error_o) begin
      err_desc_rd_o[desc_jid_o.queue] = 1'b1;
    end
  end

  // status toward the register file
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_status_o[q].desc_pi = desc_pi_q[q];
      queue_status_o[q].desc_ci = desc_ci_q[q];
      queue_status_o[q].cpl_pi = cpl_pi_q[q];
      queue_status_o[q].cpl_ci = cpl_ci_q[q];
      queue_status_o[q].flushing = flushing_q[q];
      queue_status_o[q].flush_done = flush_done_q[q];
      queue_status_o[q].completed = completed_q[q];
      queue_status_o[q].errors = errors_q[q];
      queue_status_o[q].harq_not_stored = not_stored_q[q];
      queue_status_o[q].cycles = cycles_q[q];
    end
  end

  `GDR_ASSERT_KNOWN(cpl_ready_known, cpl_ready_o)
  `GDR_ASSERT(cpl_known, cpl_valid_i |-> !$isunknown(cpl_i.queue))
  `GDR_ASSERT(outstanding_bound, outstanding_q[fetch_queue] <= MAX_OUTSTANDING)
  `GDR_ASSERT(fetch_not_blocked, fetch_valid |-> !block[fetch_queue])
  `GDR_ASSERT(written_was_outstanding, written_valid |-> (outstanding_q[written_queue] != '0))
  `GDR_ASSERT(
      completion_was_fetched,
      cpl_accept |-> ((done_index_q[cpl_i.queue] != desc_ci_q[cpl_i.queue]) || flushing_q[cpl_i.queue]))
  `GDR_ASSERT(flush_free_while_idle, flush_free_o[fetch_queue] |-> harq_idle_i[fetch_queue])

endmodule
