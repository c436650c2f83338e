`include "gdr_assert.svh"

module gdr_ldpc_lane_array
  import gdr_pkg::*;
  import gdr_ldpc_pkg::*;
#(
    parameter int unsigned LANES = 384
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic           [        ZC_W-1:0] zc_i,
    input  logic           [       LANES-1:0] lane_mask_i,
    // posterior read, one cycle after the bank read
    input  logic                              rd_valid_i,
    input  gdr_ldpc_read_t                    rd_i,
    input  logic           [        ZC_W-1:0] rd_shift_i,
    input  gdr_ldpc_fwd_e                     rd_fwd_i,
    input  logic           [LANES*POST_W-1:0] rd_data_i,
    // write-back, q buffer read cycle
    input  logic                              wr_valid_i,
    input  logic           [  ENG_SLOT_W-1:0] wr_slot_i,
    input  logic           [       POS_W-1:0] wr_pos_i,
    // updated posteriors, two cycles later
    output logic           [LANES*POST_W-1:0] wr_data_o,
    // layer results
    output logic                              parity_valid_o,
    output logic           [  ENG_SLOT_W-1:0] parity_slot_o,
    output logic                              parity_fail_o,
    output logic                              change_valid_o,
    output logic           [  ENG_SLOT_W-1:0] change_slot_o,
    output logic                              change_o
);

  localparam logic [MAG_W-1:0] MAG_LIMIT = MAG_W'(MAG_MAX);
  localparam int unsigned WIDE_W = POST_W + 2;

  typedef logic signed [WIDE_W-1:0] wide_t;

  function automatic logic [POST_W-1:0] sat_post(input wide_t value);
    if (value > wide_t'(POST_MAX)) begin
      return POST_W'(POST_MAX);
    end else if (value < -wide_t'(POST_MAX)) begin
      return POST_W'(-POST_MAX);
    end
    return value[POST_W-1:0];
  endfunction

  function automatic logic [MAG_W-1:0] offset_mag(input logic [MAG_W-1:0] value);
    return (value > MAG_W'(MS_OFFSET)) ? value - MAG_W'(MS_OFFSET) : '0;
  endfunction

  // forwarding and rotation
  logic [LANES*POST_W-1:0] write_q;
  logic [LANES*POST_W-1:0] write_delay_q;
  logic [LANES*POST_W-1:0] shifter_in;
  logic [LANES*POST_W-1:0] shifter_out;
  logic shifter_valid;

  always_comb begin
    case (rd_fwd_i)
      FWD_WRITE: shifter_in = write_q;
      FWD_DELAY: shifter_in = write_delay_q;
      default:   shifter_in = rd_data_i;
    endcase
  end

  gdr_circ_shifter #(
      .LANES (LANES),
      .WIDTH (POST_W),
      .STAGES(SHIFTER_STAGES)
  ) u_shifter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_valid_i),
      .zc_i   (zc_i),
      .shift_i(rd_shift_i),
      .data_i (shifter_in),
      .valid_o(shifter_valid),
      .data_o (shifter_out)
  );

  // read sideband alongside the shifter
  logic read_valid_q[2:4];
  gdr_ldpc_read_t read_q[2:4];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q[2] <= 1'b0;
      read_valid_q[3] <= 1'b0;
      read_valid_q[4] <= 1'b0;
    end else begin
      read_valid_q[2] <= rd_valid_i;
      read_valid_q[3] <= read_valid_q[2];
      read_valid_q[4] <= read_valid_q[3];
    end
  end

  always_ff @(posedge clk_i) begin
    read_q[2] <= rd_i;
    read_q[3] <= read_q[2];
    read_q[4] <= read_q[3];
  end

  // check message store, read for the first edge of a layer
  logic [LANES*CHECK_LANE_W-1:0] check_rd_data;
  logic [LANES*CHECK_LANE_W-1:0] check_wr_data;
  logic check_wr_en;
  gdr_ldpc_check_t [LANES-1:0] check_rd;
  gdr_ldpc_check_t [LANES-1:0] check_wr;
  gdr_ldpc_check_t [LANES-1:0] old_check_q;

  gdr_ram_1r1w #(
      .WIDTH(LANES * CHECK_LANE_W),
      .DEPTH(MAX_ROWS)
  ) u_check_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (rd_valid_i && rd_i.first),
      .rd_addr_i(rd_i.row),
      .rd_data_o(check_rd_data),
      .wr_en_i  (check_wr_en),
      .wr_addr_i(read_q[4].row),
      .wr_data_i(check_wr_data)
  );

  assign check_rd = check_rd_data;
  assign check_wr_data = check_wr;

  // running minimum, one edge per cycle
  logic [LANES-1:0][MAG_W-1:0] min1_q;
  logic [LANES-1:0][MAG_W-1:0] min2_q;
  logic [LANES-1:0][POS_W-1:0] idx_q;
  logic [LANES-1:0] sign_q;
  logic [LANES-1:0] parity_q;
  logic [LANES-1:0][MAX_ROW_DEGREE-1:0] edge_sign_q;
  logic [LANES-1:0][POST_W-1:0] q_q;
  logic [LANES-1:0] hard_q;

  logic [LANES-1:0][MAG_W-1:0] min1_d;
  logic [LANES-1:0][MAG_W-1:0] min2_d;
  logic [LANES-1:0][POS_W-1:0] idx_d;
  logic [LANES-1:0] sign_d;
  logic [LANES-1:0] parity_d;
  logic [LANES-1:0][POST_W-1:0] q_d;
  logic [LANES-1:0] hard_d;

  gdr_ldpc_summary_t [LANES-1:0] summary_q[ENG_SLOTS];
  gdr_ldpc_summary_t [LANES-1:0] summary_d;
  logic summary_we;

  assign summary_we = shifter_valid && read_q[3].last;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      summary_d[lane] = '{
          min1: min1_d[lane],
          min2: min2_d[lane],
          idx: idx_d[lane],
          sign: sign_d[lane]
      };
    end
  end

  // stored check message of the edge, one stage ahead of the shifter output
  logic [LANES-1:0][MAG_W-1:0] old_mag_d;
  logic [LANES-1:0] old_negative_d;
  logic [LANES-1:0][MAG_W-1:0] old_mag_q;
  logic [LANES-1:0] old_negative_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      gdr_ldpc_check_t old_check;
      old_check = read_q[2].first ? check_rd[lane] : old_check_q[lane];
      old_mag_d[lane] = (read_q[2].pos == old_check.idx) ? old_check.mag2 : old_check.mag1;
      old_negative_d[lane] = old_check.sign[read_q[2].pos];
      if (read_q[2].first_iter) begin
        old_mag_d[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q[2]) begin
      old_mag_q <= old_mag_d;
      old_negative_q <= old_negative_d;
      if (read_q[2].first) begin
        old_check_q <= check_rd;
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [POST_W-1:0] post;
      wide_t q_wide;
      logic [POST_W-1:0] q_value;
      logic [POST_W-1:0] q_abs;
      logic [MAG_W-1:0] mag;
      logic take_min1;

      post = shifter_out[lane*POST_W+:POST_W];

      // q = p - r
      if (old_negative_q[lane]) begin
        q_wide = wide_t'(signed'(post)) + wide_t'(old_mag_q[lane]);
      end else begin
        q_wide = wide_t'(signed'(post)) - wide_t'(old_mag_q[lane]);
      end
      q_value = sat_post(q_wide);
      q_abs = q_value[POST_W-1] ? -q_value : q_value;
      mag = (q_abs > POST_W'(MAG_MAX)) ? MAG_LIMIT : q_abs[MAG_W-1:0];

      // ties go to the lower position, which is the lower column
      take_min1 = (mag < min1_q[lane]) || ((mag == min1_q[lane]) && (read_q[3].pos < idx_q[lane]));
      if (read_q[3].first) begin
        min1_d[lane] = mag;
        min2_d[lane] = MAG_LIMIT;
        idx_d[lane] = read_q[3].pos;
        sign_d[lane] = q_value[POST_W-1];
        parity_d[lane] = post[POST_W-1];
      end else begin
        min1_d[lane] = take_min1 ? mag : min1_q[lane];
        min2_d[lane] = take_min1 ? min1_q[lane] : ((mag < min2_q[lane]) ? mag : min2_q[lane]);
        idx_d[lane] = take_min1 ? read_q[3].pos : idx_q[lane];
        sign_d[lane] = sign_q[lane] ^ q_value[POST_W-1];
        parity_d[lane] = parity_q[lane] ^ post[POST_W-1];
      end
      q_d[lane] = q_value;
      hard_d[lane] = post[POST_W-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (shifter_valid) begin
      min1_q <= min1_d;
      min2_q <= min2_d;
      idx_q <= idx_d;
      sign_q <= sign_d;
      parity_q <= parity_d;
      q_q <= q_d;
      hard_q <= hard_d;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        edge_sign_q[lane][read_q[3].pos] <= q_d[lane][POST_W-1];
      end
      if (read_q[3].last) begin
        summary_q[read_q[3].slot] <= summary_d;
      end
    end
  end

  // layer store after the last edge
  assign check_wr_en = read_valid_q[4] && read_q[4].last;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      check_wr[lane].mag1 = offset_mag(min1_q[lane]);
      check_wr[lane].mag2 = offset_mag(min2_q[lane]);
      check_wr[lane].idx  = idx_q[lane];
      check_wr[lane].sign = edge_sign_q[lane] ^ {MAX_ROW_DEGREE{sign_q[lane]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_valid_o <= 1'b0;
      parity_slot_o  <= '0;
      parity_fail_o  <= 1'b0;
    end else begin
      parity_valid_o <= check_wr_en;
      parity_slot_o  <= read_q[4].slot;
      parity_fail_o  <= |(parity_q & lane_mask_i);
    end
  end

  // q buffer, addressed by slot and edge position
  gdr_ldpc_qbuf_t [LANES-1:0] qbuf_wr;
  gdr_ldpc_qbuf_t [LANES-1:0] qbuf_rd;
  logic [LANES*QBUF_LANE_W-1:0] qbuf_rd_data;
  logic [QBUF_ADDR_W-1:0] qbuf_wr_addr;
  logic [QBUF_ADDR_W-1:0] qbuf_rd_addr;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      qbuf_wr[lane].hard = hard_q[lane];
      qbuf_wr[lane].q = q_q[lane];
    end
  end

  assign qbuf_wr_addr = {read_q[4].slot, read_q[4].pos};
  assign qbuf_rd_addr = {wr_slot_i, wr_pos_i};

  gdr_ram_1r1w #(
      .WIDTH(LANES * QBUF_LANE_W),
      .DEPTH(QBUF_DEPTH)
  ) u_qbuf_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (wr_valid_i),
      .rd_addr_i(qbuf_rd_addr),
      .rd_data_o(qbuf_rd_data),
      .wr_en_i  (read_valid_q[4]),
      .wr_addr_i(qbuf_wr_addr),
      .wr_data_i(qbuf_wr)
  );

  // the last two q values of a layer can still be on their way into the buffer
  logic write_valid_q[1:3];
  logic [ENG_SLOT_W-1:0] write_slot_q[1:3];
  logic [POS_W-1:0] write_pos_q;
  logic bypass_hit_q;
  gdr_ldpc_qbuf_t [LANES-1:0] bypass_q;
  gdr_ldpc_qbuf_t [LANES-1:0] q_entry;
  logic late_hit_q;

  always_ff @(posedge clk_i) begin
    bypass_hit_q <= read_valid_q[4] && (qbuf_wr_addr == qbuf_rd_addr);
    if (read_valid_q[4] && (qbuf_wr_addr == qbuf_rd_addr)) begin
      bypass_q <= qbuf_wr;
    end
    write_pos_q <= wr_pos_i;
    write_slot_q[1] <= wr_slot_i;
    write_slot_q[2] <= write_slot_q[1];
    write_slot_q[3] <= write_slot_q[2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q[1] <= 1'b0;
      write_valid_q[2] <= 1'b0;
      write_valid_q[3] <= 1'b0;
      late_hit_q <= 1'b0;
    end else begin
      write_valid_q[1] <= wr_valid_i;
      write_valid_q[2] <= write_valid_q[1];
      write_valid_q[3] <= write_valid_q[2];
      // the q value written at R4 in the next cycle, compared a cycle early
      late_hit_q <= read_valid_q[3] && ({read_q[3].slot, read_q[3].pos} == qbuf_rd_addr);
    end
  end

  assign qbuf_rd = qbuf_rd_data;
  assign q_entry = late_hit_q ? qbuf_wr : (bypass_hit_q ? bypass_q : qbuf_rd);

  // The summary of a write-back is selected at W0, so the slot select does not sit in front of
  // the posterior update. The first write-back of a layer can reach W0 in the cycle its summary
  // is written, and then takes it from the running minimum.
  gdr_ldpc_summary_t [LANES-1:0] write_summary_q;
  logic summary_bypass;

  assign summary_bypass = summary_we && (read_q[3].slot == wr_slot_i);

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      write_summary_q <= summary_bypass ? summary_d : summary_q[wr_slot_i];
    end
  end

  // updated posterior and hard-decision change
  logic [LANES-1:0][POST_W-1:0] post_d;
  logic [LANES-1:0] change_d;
  logic [LANES-1:0] change_q;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] mag;
      logic negative;
      wide_t post_wide;

      mag = offset_mag((write_pos_q == write_summary_q[lane].idx) ?
          write_summary_q[lane].min2 : write_summary_q[lane].min1);
      negative = write_summary_q[lane].sign ^ q_entry[lane].q[POST_W-1];
      if (negative) begin
        post_wide = wide_t'(signed'(q_entry[lane].q)) - wide_t'(mag);
      end else begin
        post_wide = wide_t'(signed'(q_entry[lane].q)) + wide_t'(mag);
      end
      post_d[lane]   = sat_post(post_wide);
      change_d[lane] = post_d[lane][POST_W-1] ^ q_entry[lane].hard;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_q[1]) begin
      write_q  <= post_d;
      change_q <= change_d;
    end
    if (write_valid_q[2]) begin
      write_delay_q <= write_q;
    end
  end

  assign wr_data_o = write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      change_valid_o <= 1'b0;
      change_slot_o <= '0;
      change_o <= 1'b0;
    end else begin
      change_valid_o <= write_valid_q[2];
      change_slot_o <= write_slot_q[2];
      change_o <= |(change_q & lane_mask_i);
    end
  end

  `GDR_ASSERT(a_shifter_aligned, shifter_valid == read_valid_q[3])
  `GDR_ASSERT(a_fwd_needs_valid, (rd_fwd_i != FWD_NONE) |-> rd_valid_i)
  `GDR_ASSERT(a_fwd_write_source, (rd_fwd_i == FWD_WRITE) |-> write_valid_q[2])
  `GDR_ASSERT(a_fwd_delay_source, (rd_fwd_i == FWD_DELAY) |-> write_valid_q[3])
  `GDR_ASSERT(a_late_hit_aligned,
              late_hit_q == (read_valid_q[4] && (qbuf_wr_addr == {write_slot_q[1], write_pos_q})))

endmodule
