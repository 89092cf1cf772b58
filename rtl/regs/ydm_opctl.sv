`include "ydm_assert.svh"

module ydm_opctl
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_CHANNELS = 4,
  parameter int unsigned NUM_PORTS = 6
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_req_i,
  input logic switch_req_i,
  input logic [POINT_W-1:0] switch_point_i,
  input logic drain_req_i,
  input logic [NUM_CHANNELS-1:0] seq_busy_i,
  input logic [NUM_CHANNELS-1:0] seq_join_i,
  input logic [NUM_CHANNELS-1:0] chan_empty_i,
  input logic [NUM_PORTS-1:0] port_idle_i,
  output logic [NUM_CHANNELS-1:0] seq_start_o,
  output seq_entry_e seq_entry_o,
  output logic [POINT_W-1:0] seq_point_o,
  output logic join_release_o,
  output logic cfg_state_o,
  output logic switch_busy_o,
  output logic switch_ignored_o,
  output logic [POINT_W-1:0] cur_point_o
);

  // placeholder until the unit body lands
  assign seq_start_o = '0;
  assign seq_entry_o = SEQ_INIT;
  assign seq_point_o = '0;
  assign join_release_o = '0;
  assign cfg_state_o = '0;
  assign switch_busy_o = '0;
  assign switch_ignored_o = '0;
  assign cur_point_o = '0;

endmodule
