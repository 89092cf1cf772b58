`include "ydm_assert.svh"

module ydm_refresh
  import ydm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input refresh_cfg_t refresh_cfg_i,
  input logic [SEQ_DEPTH-1:0][31:0] seq_table_i,
  input timing_set_t tset_i,
  input slot_cmd_t [1:0] slot_i,
  input logic [NUM_BANKS-1:0] hit_pending_i,
  input logic [NUM_BANKS-1:0] bank_open_i,
  input logic chan_idle_i,
  input power_e power_i,
  input logic seq_busy_i,
  input logic mrr_valid_i,
  input logic [MR_DATA_W-1:0] mrr_data_i,
  output logic maint_req_o,
  output phy_cmd_t maint_cmd_o,
  output logic maint_urgent_o,
  input logic maint_gnt_i,
  output logic [NUM_BANKS-1:0] bank_block_o,
  output logic [7:0] debt_o
);

  // placeholder until the unit body lands
  assign maint_req_o = '0;
  assign maint_cmd_o = '0;
  assign maint_urgent_o = '0;
  assign bank_block_o = '0;
  assign debt_o = '0;

endmodule
