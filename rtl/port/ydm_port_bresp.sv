`include "ydm_assert.svh"

module ydm_port_bresp
  import ydm_pkg::*;
  import ydm_port_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic retire_i,
    input logic [AXI_ID_W-1:0] retire_id_i,
    input axi_resp_e retire_resp_i,
    input logic retire_last_i,
    output logic room_o,
    output axi_b_t b_o,
    output logic bvalid_o,
    input logic bready_i,
    output logic busy_o
);

  axi_resp_e burst_resp_q;
  axi_resp_e burst_resp;
  axi_b_t push_data;
  logic push;
  logic full;
  logic empty;
  logic [$clog2(DEPTH+1)-1:0] count;

  // worst response over the pieces of the burst
  assign burst_resp = worse_resp(burst_resp_q, retire_resp_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_resp_q <= RESP_OKAY;
    end else if (retire_i) begin
      burst_resp_q <= retire_last_i ? RESP_OKAY : burst_resp;
    end
  end

  assign push = retire_i && retire_last_i;
  assign push_data.id = retire_id_i;
  assign push_data.resp = burst_resp;

  ydm_fifo #(
      .data_t(axi_b_t),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (push),
      .data_i (push_data),
      .full_o (full),
      .pop_i  (bvalid_o && bready_i),
      .data_o (b_o),
      .empty_o(empty),
      .count_o(count)
  );

  assign room_o   = !full;
  assign bvalid_o = !empty;
  assign busy_o   = !empty || burst_resp_q != RESP_OKAY;

  // checks
  `YDM_ASSERT(push_room_a, push |-> !full)
  `YDM_ASSERT(count_range_a, 32'(count) <= DEPTH)
  `YDM_ASSERT(bvalid_stable_a, bvalid_o && !bready_i |=> bvalid_o && $stable(b_o))

endmodule
