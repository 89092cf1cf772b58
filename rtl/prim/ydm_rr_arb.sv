`include "ydm_assert.svh"

module ydm_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o
);

  logic [N-1:0] priority_mask_d, priority_mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] unmasked_gnt;
  logic [N-1:0] above_gnt;

  // The mask covers the requesters at and after the pointer. When none of them
  // requests, the lowest requester overall wins, which closes the ring.
  assign masked_req = req_i & priority_mask_q;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign unmasked_gnt = req_i & (~req_i + 1'b1);
  assign gnt_o = (|masked_req) ? masked_gnt : unmasked_gnt;

  // grant index
  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned requester = 0; requester < N; requester++) begin
      gnt_idx_o |= gnt_o[requester] ? IDX_W'(requester) : '0;
    end
  end

  // pointer
  assign above_gnt[0] = 1'b0;
  for (genvar requester = 1; requester < N; requester++) begin : g_above
    assign above_gnt[requester] = |gnt_o[requester-1:0];
  end

  assign priority_mask_d = (advance_i && (|req_i)) ? above_gnt : priority_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
    end else begin
      priority_mask_q <= priority_mask_d;
    end
  end

  // checks
  `YDM_ASSERT_INIT(width_valid_a, N >= 1)
  `YDM_ASSERT(gnt_onehot_a, $onehot0(gnt_o))
  `YDM_ASSERT(gnt_when_req_a, (|req_i) |-> (|gnt_o))
  `YDM_ASSERT(gnt_requested_a, (gnt_o & ~req_i) == '0)
  `YDM_ASSERT(gnt_idx_match_a, (|gnt_o) |-> gnt_o[gnt_idx_o])
  `YDM_ASSERT(mask_contiguous_a, (~priority_mask_q & (~priority_mask_q + 1'b1)) == '0)
  `YDM_ASSERT_KNOWN(gnt_known_a, gnt_o)

endmodule
