module ydm_txq_ins_cover #(
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic s2_rd_i,
    input logic s2_wr_i,
    input logic has_latest_i,
    input logic covered_i,
    input logic merge_i,
    input logic fwd_i,
    input logic wr_pick_valid_i,
    input logic [WRQ_W-1:0] wr_pick_idx_i,
    input logic [WRQ_W-1:0] latest_idx_i,
    input logic [WRQ_DEPTH-1:0] s2_wr_match_i,
    input logic wr_picked_i,
    input logic [WRQ_W-1:0] wr_picked_idx_i,
    input logic [WRQ_DEPTH-1:0] block_ahead_i,
    input logic refused_i
);

  // insertion table rows
  ins_wr_new_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2_wr_i && !merge_i && !has_latest_i);
  ins_wr_merge_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2_wr_i && merge_i);
  ins_wr_chain_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2_wr_i && !merge_i && has_latest_i);
  ins_rd_new_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2_rd_i && !has_latest_i);
  ins_rd_forward_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2_rd_i && fwd_i);
  ins_rd_held_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2_rd_i && !fwd_i && has_latest_i);

  // a held read whose latest write lacks some of its bytes
  rd_partial_write_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      s2_rd_i && has_latest_i && !covered_i);

  // design review DR1 window
  dr1_pick_same_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_rd_i || s2_wr_i) && has_latest_i && wr_pick_valid_i
      && (wr_pick_idx_i == latest_idx_i));
  dr1_pick_prev_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_rd_i || s2_wr_i) && wr_picked_i && s2_wr_match_i[wr_picked_idx_i]);

  // block from stage 1 with neither pin nor merge, and a refused latest write
  block_unused_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_rd_i || s2_wr_i) && (block_ahead_i != '0) && !merge_i && !fwd_i);
  block_refused_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (s2_rd_i || s2_wr_i) && has_latest_i && refused_i && (block_ahead_i == '0));

endmodule

bind ydm_txq_ins ydm_txq_ins_cover #(
    .WRQ_DEPTH(WRQ_DEPTH)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s2_rd_i        (s2_rd),
    .s2_wr_i        (s2_wr),
    .has_latest_i   (has_latest),
    .covered_i      (covered),
    .merge_i        (merge),
    .fwd_i          (fwd),
    .wr_pick_valid_i(wr_pick_valid_i),
    .wr_pick_idx_i  (wr_pick_idx_i),
    .latest_idx_i   (latest_idx),
    .s2_wr_match_i  (s2_wr_match_q),
    .wr_picked_i    (wr_picked_q),
    .wr_picked_idx_i(wr_picked_idx_q),
    .block_ahead_i  (block_ahead_q),
    .refused_i      (|(latest & wr_refuse_i))
);
