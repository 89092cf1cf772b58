module ydm_txq_cover #(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic wr_alloc_i,
    input logic [WRQ_DEPTH-1:0] wr_alloc_waw_i,
    input logic [WRQ_W-1:0] latest_idx_i,
    input logic [RDQ_DEPTH-1:0] rd_hold_i,
    input logic [RDQ_DEPTH-1:0][WRQ_W-1:0] rd_hold_idx_i
);

  logic held_on_latest;

  always_comb begin
    held_on_latest = 1'b0;
    for (int read = 0; read < RDQ_DEPTH; read++) begin
      if (rd_hold_i[read] && (rd_hold_idx_i[read] == latest_idx_i)) begin
        held_on_latest = 1'b1;
      end
    end
  end

  // second review R1
  chain_behind_held_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      wr_alloc_i && (wr_alloc_waw_i != '0) && held_on_latest);

endmodule

bind ydm_txq ydm_txq_cover #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .wr_alloc_i    (wr_alloc),
    .wr_alloc_waw_i(wr_alloc_waw),
    .latest_idx_i  (latest_idx),
    .rd_hold_i     (rd_hold),
    .rd_hold_idx_i (rd_hold_idx)
);
