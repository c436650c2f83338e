`include "gdr_assert.svh"

module gdr_harq_cols
  import gdr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    start_i,
    input  logic [MAX_CB_PAGES-1:0] written_i,
    input  logic [       NCB_W-1:0] ncb_i,
    input  logic [        ZC_W-1:0] zc_i,
    output logic                    done_o,
    output logic [       COL_W-1:0] cols_o
);

  localparam int unsigned STEP_W = 3;
  localparam int unsigned QUOT_BITS = 7;

  logic busy_q;
  logic [STEP_W-1:0] step_q;
  logic [NCB_W-1:0] rem_q;
  logic [QUOT_BITS-1:0] quot_q;
  logic [ZC_W-1:0] zc_q;

  logic [CB_PAGE_W-1:0] top_page;
  logic [NCB_W:0] page_end;
  logic [NCB_W-1:0] last_pos;
  logic [NCB_W+QUOT_BITS-1:0] trial;
  logic fits;
  logic [QUOT_BITS-1:0] quot_next;

  // last position below ncb of the highest written page
  always_comb begin
    top_page = '0;
    for (int page = 0; page < MAX_CB_PAGES; page++) begin
      if (written_i[page]) begin
        top_page = CB_PAGE_W'(page);
      end
    end
    page_end = (NCB_W + 1)'(top_page + 1'b1) * (NCB_W + 1)'(HARQ_PAGE_LLRS);
    last_pos = (page_end > (NCB_W + 1)'(ncb_i)) ? ncb_i - 1'b1 : NCB_W'(page_end - 1'b1);
  end

  // restoring division by zc, one quotient bit per cycle
  assign trial = (NCB_W + QUOT_BITS)'(zc_q) << step_q;
  assign fits  = (NCB_W + QUOT_BITS)'(rem_q) >= trial;

  always_comb begin
    quot_next = quot_q;
    quot_next[step_q] = fits;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      step_q <= STEP_W'(QUOT_BITS - 1);
    end else if (busy_q) begin
      step_q <= step_q - 1'b1;
      if (step_q == '0) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      rem_q  <= last_pos;
      quot_q <= '0;
      zc_q   <= zc_i;
    end else if (busy_q) begin
      quot_q <= quot_next;
      if (fits) begin
        rem_q <= rem_q - NCB_W'(trial);
      end
    end
  end

  // two punctured columns lead the circular buffer
  assign done_o = busy_q && (step_q == '0);
  assign cols_o = COL_W'(quot_next) + COL_W'(2);

  `GDR_ASSERT(start_when_idle, start_i |-> !busy_q)
  `GDR_ASSERT(start_with_page, start_i |-> (written_i != '0))
  `GDR_ASSERT(divisor_nonzero, start_i |-> (zc_i != '0))
  `GDR_ASSERT_KNOWN(done_known, done_o)

endmodule
