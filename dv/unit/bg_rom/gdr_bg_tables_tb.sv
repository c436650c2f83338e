module gdr_bg_tables_tb (
    input  gdr_pkg::gdr_bg_e                                        bg_i,
    input  logic                     [          gdr_pkg::ILS_W-1:0] ils_i,
    input  logic                     [         gdr_pkg::EDGE_W-1:0] edge_i,
    input  logic                     [          gdr_pkg::COL_W-1:0] index_i,
    input  logic                     [           gdr_pkg::ZC_W-1:0] zc_i,
    output logic                     [          gdr_pkg::COL_W-1:0] col_o,
    output logic                     [        gdr_pkg::SHIFT_W-1:0] shift_o,
    output logic                     [    gdr_bg_pkg::DEGREE_W-1:0] row_degree_o,
    output logic                     [         gdr_pkg::EDGE_W-1:0] row_first_edge_o,
    output logic                     [         gdr_pkg::EDGE_W-1:0] circulants_o,
    output logic                     [gdr_bg_pkg::COL_DEGREE_W-1:0] col_degree_o,
    output logic                     [        gdr_pkg::LAYER_W-1:0] layer_o,
    output logic                     [           gdr_pkg::ZC_W-1:0] lifting_size_o,
    output gdr_bg_pkg::gdr_zc_info_t                                zc_info_o
);

  localparam int unsigned SIZE_INDEX_W = $clog2(gdr_bg_pkg::NUM_LIFTING_SIZES);

  gdr_bg_rom u_rom (
      .bg_i   (bg_i),
      .ils_i  (ils_i),
      .edge_i (edge_i),
      .col_o  (col_o),
      .shift_o(shift_o)
  );

  assign row_degree_o = gdr_bg_pkg::gdr_row_degree(bg_i, index_i[gdr_pkg::LAYER_W-1:0]);
  assign row_first_edge_o = gdr_bg_pkg::gdr_row_first_edge(bg_i, index_i[gdr_pkg::LAYER_W-1:0]);
  assign circulants_o = gdr_bg_pkg::gdr_circulants(bg_i, index_i[gdr_pkg::LAYER_W-1:0]);
  assign col_degree_o = gdr_bg_pkg::gdr_col_degree(bg_i, index_i);
  assign layer_o = gdr_bg_pkg::gdr_layer_order(bg_i, index_i[gdr_pkg::LAYER_W-1:0]);
  assign lifting_size_o = gdr_bg_pkg::LIFTING_SIZES[index_i[SIZE_INDEX_W-1:0]];
  assign zc_info_o = gdr_bg_pkg::gdr_zc_lookup(zc_i);

endmodule
