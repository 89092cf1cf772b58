`include "ydm_assert.svh"

module ydm_port
  import ydm_pkg::*;
#(
  parameter int unsigned PORT_INDEX = 0,
  parameter int unsigned NUM_CHANNELS = 4
) (
  input logic clk_i,
  input logic rst_ni,
  input map_cfg_t map_cfg_i,
  input port_cfg_t port_cfg_i,
  input logic cfg_state_i,
  input axi_ax_t aw_i,
  input logic awvalid_i,
  output logic awready_o,
  input axi_w_t w_i,
  input logic wvalid_i,
  output logic wready_o,
  output axi_b_t b_o,
  output logic bvalid_o,
  input logic bready_i,
  input axi_ax_t ar_i,
  input logic arvalid_i,
  output logic arready_o,
  output axi_r_t r_o,
  output logic rvalid_o,
  input logic rready_i,
  output logic rd_req_valid_o,
  output rd_piece_t rd_req_o,
  input logic rd_gnt_i,
  output logic wr_req_valid_o,
  output wr_piece_t wr_req_o,
  input logic wr_gnt_i,
  output wr_line_t wr_line_o,
  input logic [NUM_CHANNELS-1:0] rb_fill_valid_i,
  input rb_owner_t [NUM_CHANNELS-1:0] rb_fill_i,
  input logic [NUM_CHANNELS-1:0][PIECE_W-1:0] rb_fill_data_i,
  output logic [NUM_CHANNELS-1:0] rb_rd_req_o,
  output logic [NUM_CHANNELS-1:0][RB_IDX_W-1:0] rb_rd_line_o,
  input logic [NUM_CHANNELS-1:0] rb_rd_gnt_i,
  input logic [NUM_CHANNELS-1:0] rb_rd_valid_i,
  input logic [NUM_CHANNELS-1:0][PIECE_W-1:0] rb_rd_data_i,
  output logic [NUM_CHANNELS-1:0] rb_free_o,
  output logic [NUM_CHANNELS-1:0][RB_IDX_W-1:0] rb_free_line_o,
  output logic idle_o
);

  // placeholder until the unit body lands
  assign awready_o = '0;
  assign wready_o = '0;
  assign b_o = '0;
  assign bvalid_o = '0;
  assign arready_o = '0;
  assign r_o = '0;
  assign rvalid_o = '0;
  assign rd_req_valid_o = '0;
  assign rd_req_o = '0;
  assign wr_req_valid_o = '0;
  assign wr_req_o = '0;
  assign wr_line_o = '0;
  assign rb_rd_req_o = '0;
  assign rb_rd_line_o = '0;
  assign rb_free_o = '0;
  assign rb_free_line_o = '0;
  assign idle_o = '0;

endmodule
