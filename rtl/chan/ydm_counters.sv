`include "ydm_assert.svh"

module ydm_counters
  import ydm_pkg::*;
#(
  parameter int unsigned RDQ_DEPTH = 64,
  parameter int unsigned WRQ_DEPTH = 48
) (
  input logic clk_i,
  input logic rst_ni,
  input logic snapshot_i,
  input logic clear_i,
  input slot_cmd_t [1:0] slot_i,
  input timing_set_t tset_i,
  input logic [RDQ_W:0] rd_count_i,
  input logic [WRQ_W:0] wr_count_i,
  input logic [7:0] refresh_debt_i,
  input logic upd_ack_i,
  output chan_counters_t counters_o
);

  localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH);
  localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH);

  // placeholder until the unit body lands
  assign counters_o = '0;

endmodule
