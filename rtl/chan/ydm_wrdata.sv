`include "ydm_assert.svh"

module ydm_wrdata
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 6,
  parameter int unsigned WRQ_DEPTH = 48
) (
  input logic clk_i,
  input logic rst_ni,
  input timing_set_t tset_i,
  input wr_line_t [NUM_PORTS-1:0] wr_line_i,
  input logic ins_s1_valid_i,
  input logic [PORT_W-1:0] ins_s1_port_i,
  input logic wb_we_i,
  input logic [WRQ_W-1:0] wb_slot_i,
  input slot_cmd_t [1:0] slot_i,
  input logic wd_start_i,
  output logic phy_wrdata_valid_o,
  output logic [PHY_DATA_W-1:0] phy_wrdata_o,
  output logic [PHY_MASK_W-1:0] phy_wrmask_o,
  input logic fwd_req_valid_i,
  input logic [WRQ_W-1:0] fwd_req_slot_i,
  input rb_owner_t fwd_req_owner_i,
  output logic fwd_req_ready_o,
  output logic fwd_done_o,
  output logic [WRQ_W-1:0] fwd_done_slot_o,
  output logic fwd_fill_valid_o,
  output rb_owner_t fwd_fill_owner_o,
  output logic [PIECE_W-1:0] fwd_fill_data_o,
  input logic fwd_fill_ready_i
);

  localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH);

  // placeholder until the unit body lands
  assign phy_wrdata_valid_o = '0;
  assign phy_wrdata_o = '0;
  assign phy_wrmask_o = '0;
  assign fwd_req_ready_o = '0;
  assign fwd_done_o = '0;
  assign fwd_done_slot_o = '0;
  assign fwd_fill_valid_o = '0;
  assign fwd_fill_owner_o = '0;
  assign fwd_fill_data_o = '0;

endmodule
