module ydm_txq_rd_cover #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned IDX_W = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ecc_en_i,
    input logic alloc_i,
    input logic alloc_checked_i,
    input logic pick_valid_i,
    input logic [IDX_W-1:0] pick_idx_i,
    input logic pick_check_i,
    input logic [DEPTH-1:0] own_check_i,
    input logic [DEPTH-1:0] line_evicted_i
);

  // check rd and data rds without one
  check_rd_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      pick_valid_i && pick_check_i);
  insert_hit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_en_i && alloc_i && alloc_checked_i);
  data_rd_hit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ecc_en_i && pick_valid_i && !pick_check_i && !own_check_i[pick_idx_i]);

  // line taken from a queued read
  line_replaced_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      line_evicted_i != '0);

endmodule

bind ydm_txq_rd ydm_txq_rd_cover #(
    .DEPTH(DEPTH)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ecc_en_i       (ecc_en_i),
    .alloc_i        (alloc_i),
    .alloc_checked_i(alloc_checked_i),
    .pick_valid_i   (pick_valid_i),
    .pick_idx_i     (pick_idx_i),
    .pick_check_i   (pick_check_i),
    .own_check_i    (rd_own_check_q),
    .line_evicted_i (line_evicted)
);
