`include "ydm_assert.svh"

module ydm_sched_pick #(
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic [DEPTH-1:0]            cand_i,
    input  logic [DEPTH-1:0]            urgent_i,
    input  logic [DEPTH-1:0][DEPTH-1:0] older_i,
    output logic                        valid_o,
    output logic [DEPTH-1:0]            onehot_o,
    output logic [IDX_W-1:0]            idx_o
);

  logic [DEPTH-1:0] urgent_cand;
  logic [DEPTH-1:0] field;

  // urgent entries first, then the oldest through the age matrix
  assign urgent_cand = cand_i & urgent_i;
  assign field = (urgent_cand != '0) ? urgent_cand : cand_i;

  for (genvar i = 0; i < DEPTH; i++) begin : g_oldest
    assign onehot_o[i] = field[i] && ((field & older_i[i]) == '0);
  end

  assign valid_o = cand_i != '0;

  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      idx_o |= onehot_o[i] ? IDX_W'(i) : '0;
    end
  end

endmodule
