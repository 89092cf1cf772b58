`include "ydm_assert.svh"

module ydm_port_arb
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_PORTS = 6,
  parameter int unsigned CHANNEL_INDEX = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input port_cfg_t [MAX_PORTS-1:0] port_cfg_i,
  input logic [NUM_PORTS-1:0] rd_req_valid_i,
  input rd_piece_t [NUM_PORTS-1:0] rd_req_i,
  output logic [NUM_PORTS-1:0] rd_gnt_o,
  input logic [NUM_PORTS-1:0] wr_req_valid_i,
  input wr_piece_t [NUM_PORTS-1:0] wr_req_i,
  output logic [NUM_PORTS-1:0] wr_gnt_o,
  input logic intake_block_i,
  input logic rdq_ok_i,
  input logic wrq_ok_i,
  input logic rb_line_ok_i,
  input logic [RB_IDX_W-1:0] rb_free_line_i,
  input logic [NUM_PORTS-1:0] rb_quota_ok_i,
  output logic rb_alloc_o,
  output logic [PORT_W-1:0] rb_alloc_port_o,
  output logic ins_valid_o,
  output ins_req_t ins_o,
  output logic fast_valid_o,
  output dram_addr_t fast_addr_o
);

  // placeholder until the unit body lands
  assign rd_gnt_o = '0;
  assign wr_gnt_o = '0;
  assign rb_alloc_o = '0;
  assign rb_alloc_port_o = '0;
  assign ins_valid_o = '0;
  assign ins_o = '0;
  assign fast_valid_o = '0;
  assign fast_addr_o = '0;

endmodule
