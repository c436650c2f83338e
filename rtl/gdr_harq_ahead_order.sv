`include "gdr_assert.svh"

module gdr_harq_ahead_order #(
    parameter  int unsigned ENTRIES = 8,
    localparam int unsigned ENT_W   = $clog2(ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // a new entry, picked after every entry it meets here
    input logic             alloc_i,
    input logic [ENT_W-1:0] alloc_ent_i,

    // the staged entry is set aside until the next pass
    input logic             pass_i,
    input logic [ENT_W-1:0] pass_ent_i,

    // buffer pages were freed
    input logic restart_i,

    // entry to stage next
    output logic             valid_o,
    input  logic             pop_i,
    output logic [ENT_W-1:0] ent_o
);

  // older_q[a][b] is set when entry b was picked behind entry a
  logic [ENTRIES-1:0] older_q[ENTRIES];
  logic [ENTRIES-1:0] queued_q;
  logic [ENTRIES-1:0] aside_q;

  logic [ENTRIES-1:0] fresh;
  logic [ENTRIES-1:0] pool;
  logic [ENTRIES-1:0] oldest;
  logic sweep_end;

  // entries not yet set aside in this pass, or every queued entry once all are
  assign fresh = queued_q & ~aside_q;
  assign sweep_end = (fresh == '0);
  assign pool = sweep_end ? queued_q : fresh;
  assign valid_o = (queued_q != '0);

  always_comb begin
    ent_o = '0;
    for (int ent = 0; ent < ENTRIES; ent++) begin
      logic behind;
      behind = 1'b0;
      for (int other = 0; other < ENTRIES; other++) begin
        if ((other != ent) && pool[other] && older_q[other][ent]) begin
          behind = 1'b1;
        end
      end
      oldest[ent] = pool[ent] && !behind;
      if (oldest[ent]) begin
        ent_o = ent_o | ENT_W'(ent);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int ent = 0; ent < ENTRIES; ent++) begin
        older_q[ent] <= '0;
      end
      queued_q <= '0;
      aside_q  <= '0;
    end else begin
      if (alloc_i) begin
        for (int ent = 0; ent < ENTRIES; ent++) begin
          older_q[ent][alloc_ent_i] <= 1'b1;
        end
        older_q[alloc_ent_i] <= '0;
      end

      for (int ent = 0; ent < ENTRIES; ent++) begin
        if ((alloc_i && (alloc_ent_i == ENT_W'(ent))) || (pass_i && (pass_ent_i == ENT_W'(ent)))) begin
          queued_q[ent] <= 1'b1;
        end else if (pop_i && (ent_o == ENT_W'(ent))) begin
          queued_q[ent] <= 1'b0;
        end
      end

      // a new pass starts from the oldest entry when pages were freed or every entry was tried
      if (pass_i) begin
        aside_q[pass_ent_i] <= 1'b1;
      end
      if (alloc_i) begin
        aside_q[alloc_ent_i] <= 1'b0;
      end
      if (restart_i || (pop_i && sweep_end)) begin
        aside_q <= '0;
      end
    end
  end

  `GDR_ASSERT(one_oldest, $onehot0(oldest) && ((pool != '0) == (oldest != '0)))
  `GDR_ASSERT(pop_when_valid, pop_i |-> valid_o)
  `GDR_ASSERT(alloc_not_queued, alloc_i |-> !queued_q[alloc_ent_i])
  `GDR_ASSERT(pass_not_queued, pass_i |-> !queued_q[pass_ent_i])
  `GDR_ASSERT(alloc_pass_apart, (alloc_i && pass_i) |-> (alloc_ent_i != pass_ent_i))

endmodule
