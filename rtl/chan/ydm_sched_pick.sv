`include "ydm_assert.svh"

module ydm_sched_pick #(
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic [DEPTH-1:0]            cand_i,
    // rank_i[i][j] is set when entry j goes ahead of entry i
    input  logic [DEPTH-1:0][DEPTH-1:0] rank_i,
    output logic                        valid_o,
    output logic [DEPTH-1:0]            onehot_o,
    output logic [IDX_W-1:0]            idx_o
);

  for (genvar i = 0; i < DEPTH; i++) begin : g_first
    assign onehot_o[i] = cand_i[i] && ((cand_i & rank_i[i]) == '0);
  end

  assign valid_o = cand_i != '0;

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      idx_o |= onehot_o[i] ? IDX_W'(i) : '0;
    end
  end

endmodule
