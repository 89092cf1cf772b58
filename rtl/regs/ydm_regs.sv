`include "ydm_assert.svh"

module ydm_regs
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_CHANNELS = 4,
  parameter int unsigned NUM_PORTS = 6,
  parameter int unsigned RDQ_DEPTH = 64,
  parameter int unsigned WRQ_DEPTH = 48
) (
  input logic clk_i,
  input logic rst_ni,
  input logic psel_i,
  input logic penable_i,
  input logic pwrite_i,
  input logic [APB_ADDR_W-1:0] paddr_i,
  input logic [APB_DATA_W-1:0] pwdata_i,
  input logic [APB_DATA_W/8-1:0] pstrb_i,
  input logic [2:0] pprot_i,
  output logic [APB_DATA_W-1:0] prdata_o,
  output logic pready_o,
  output logic pslverr_o,
  output logic irq_o,
  output ydm_cfg_t cfg_o,
  output logic [SEQ_DEPTH-1:0][31:0] seq_table_o,
  input logic cfg_state_i,
  output logic init_req_o,
  output logic switch_req_o,
  output logic [POINT_W-1:0] switch_point_o,
  output logic drain_req_o,
  output logic snapshot_o,
  output logic counter_clear_o,
  input logic switch_busy_i,
  input logic switch_ignored_i,
  input logic [POINT_W-1:0] cur_point_i,
  input chan_status_t [NUM_CHANNELS-1:0] status_i,
  input chan_counters_t [NUM_CHANNELS-1:0] counters_i
);

  // placeholder until the unit body lands
  assign prdata_o = '0;
  assign pready_o = '0;
  assign pslverr_o = '0;
  assign irq_o = '0;
  assign cfg_o = '0;
  assign seq_table_o = '0;
  assign init_req_o = '0;
  assign switch_req_o = '0;
  assign switch_point_o = '0;
  assign drain_req_o = '0;
  assign snapshot_o = '0;
  assign counter_clear_o = '0;

endmodule
