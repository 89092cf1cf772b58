`include "ydm_assert.svh"

module ydm_rdret
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 6
) (
  input logic clk_i,
  input logic rst_ni,
  input port_cfg_t [MAX_PORTS-1:0] port_cfg_i,
  input logic rb_alloc_i,
  input logic [PORT_W-1:0] rb_alloc_port_i,
  output logic rb_line_ok_o,
  output logic [RB_IDX_W-1:0] rb_free_line_o,
  output logic [NUM_PORTS-1:0] rb_quota_ok_o,
  input logic rd_fill_valid_i,
  input rb_owner_t rd_fill_owner_i,
  input logic [PIECE_W-1:0] rd_fill_data_i,
  input logic fwd_fill_valid_i,
  input rb_owner_t fwd_fill_owner_i,
  input logic [PIECE_W-1:0] fwd_fill_data_i,
  output logic fwd_fill_ready_o,
  output logic fill_valid_o,
  output rb_owner_t fill_o,
  output logic [PIECE_W-1:0] fill_data_o,
  input logic [NUM_PORTS-1:0] rd_req_i,
  input logic [NUM_PORTS-1:0][RB_IDX_W-1:0] rd_line_i,
  output logic [NUM_PORTS-1:0] rd_gnt_o,
  output logic [NUM_PORTS-1:0] rd_valid_o,
  output logic [PIECE_W-1:0] rd_data_o,
  input logic [NUM_PORTS-1:0] free_i,
  input logic [NUM_PORTS-1:0][RB_IDX_W-1:0] free_line_i
);

  // placeholder until the unit body lands
  assign rb_line_ok_o = '0;
  assign rb_free_line_o = '0;
  assign rb_quota_ok_o = '0;
  assign fwd_fill_ready_o = '0;
  assign fill_valid_o = '0;
  assign fill_o = '0;
  assign fill_data_o = '0;
  assign rd_gnt_o = '0;
  assign rd_valid_o = '0;
  assign rd_data_o = '0;

endmodule
