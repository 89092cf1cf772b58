`include "ydm_assert.svh"

module ydm_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic first_q;
  logic second_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= 1'b0;
      second_q <= 1'b0;
    end else begin
      first_q  <= 1'b1;
      second_q <= first_q;
    end
  end

  assign rst_no = second_q;

  // checks
  `YDM_ASSERT(release_order_a, rst_no |-> first_q)
  `YDM_ASSERT(release_follows_first_a, first_q |=> rst_no)
  `YDM_COVER(release_c, $rose(rst_no))

endmodule
