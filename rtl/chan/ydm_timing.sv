`include "ydm_assert.svh"

module ydm_timing
  import ydm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input timing_set_t [NUM_POINTS-1:0] tset_prog_i,
  input logic tset_load_i,
  input logic [POINT_W-1:0] tset_point_i,
  output timing_set_t tset_o,
  input slot_cmd_t [1:0] slot_i,
  input power_e power_i,
  input logic seq_busy_i,
  input logic upd_hold_i,
  output logic [NUM_BANKS-1:0] act_rdy_o,
  output logic [NUM_BANKS-1:0] rd_rdy_o,
  output logic [NUM_BANKS-1:0] wr_rdy_o,
  output logic [NUM_BANKS-1:0] pre_rdy_o,
  output logic [NUM_BANKS-1:0] refpb_rdy_o,
  output logic prea_rdy_o,
  output logic refab_rdy_o,
  output logic mr_rdy_o,
  output logic power_rdy_o,
  output logic [NUM_BANKS-1:0] bank_open_o,
  output logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row_o,
  output logic idle_o
);

  // placeholder until the unit body lands
  assign tset_o = '0;
  assign act_rdy_o = '0;
  assign rd_rdy_o = '0;
  assign wr_rdy_o = '0;
  assign pre_rdy_o = '0;
  assign refpb_rdy_o = '0;
  assign prea_rdy_o = '0;
  assign refab_rdy_o = '0;
  assign mr_rdy_o = '0;
  assign power_rdy_o = '0;
  assign bank_open_o = '0;
  assign bank_row_o = '0;
  assign idle_o = '0;

endmodule
