`include "gdr_prove.svh"

module gdr_fifo_prop #(
    parameter int unsigned WIDTH = 3,
    parameter int unsigned DEPTH = 3,
    parameter bit FLUSH = 1'b1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned STIM_W = 3 + WIDTH
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic [STIM_W-1:0] stim_i
);

  `GDR_PROVE_START

  logic             flush_raw;
  logic             flush;
  logic             push_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] push_data;
  logic             push_ready;
  logic             pop_valid;
  logic [WIDTH-1:0] pop_data;
  logic [CNT_W-1:0] count;

  // reference queue, entry 0 is the oldest
  logic [DEPTH-1:0][WIDTH-1:0] model_q;
  logic [CNT_W-1:0] model_count_q;
  logic model_push;
  logic model_pop;

  assign {flush_raw, push_valid, pop_ready, push_data} = stim_i;
  assign flush = FLUSH && flush_raw;

  gdr_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  assign model_push = push_valid && (model_count_q != CNT_W'(DEPTH));
  assign model_pop  = pop_ready && (model_count_q != '0);

  // a flush empties the queue and drops a push of the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CNT_W'(model_push) - CNT_W'(model_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (model_pop) begin
      for (int unsigned entry = 0; entry + 1 < DEPTH; entry++) begin
        model_q[entry] <= model_q[entry+1];
      end
    end
    if (model_push && !flush) begin
      model_q[32'(model_count_q)-32'(model_pop)] <= push_data;
    end
  end

  `GDR_PROVE(p_count, count == model_count_q)
  `GDR_PROVE(p_push_ready, push_ready == (model_count_q != CNT_W'(DEPTH)))
  `GDR_PROVE(p_pop_valid, pop_valid == (model_count_q != '0))
  `GDR_PROVE(p_order, !pop_valid || (pop_data == model_q[0]))

  `GDR_PROVE_COVER(c_full_push_pop, push_valid && pop_ready && (count == CNT_W'(DEPTH)))
  `GDR_PROVE_COVER(c_flush_full, flush && (count == CNT_W'(DEPTH)))

endmodule
