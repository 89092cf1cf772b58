`include "ydm_assert.svh"

module ydm_phy_if
  import ydm_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input phy_cfg_t phy_cfg_i,
  input timing_set_t tset_i,
  input slot_cmd_t [1:0] slot_i,
  output phy_cmd_t [1:0] phy_cmd_o,
  output logic wd_start_o,
  input logic phy_rddata_valid_i,
  input logic [PHY_DATA_W-1:0] phy_rddata_i,
  output logic rd_fill_valid_o,
  output rb_owner_t rd_fill_owner_o,
  output logic [PIECE_W-1:0] rd_fill_data_o,
  output logic mrr_valid_o,
  output logic [MR_DATA_W-1:0] mrr_data_o,
  input logic seq_busy_i,
  input power_e power_i,
  input logic [NUM_BANKS-1:0] bank_open_i,
  input logic timing_idle_i,
  input logic phy_upd_req_i,
  output logic phy_upd_ack_o,
  input logic phy_retrain_req_i,
  output logic phy_retrain_ack_o,
  output logic upd_hold_o,
  output logic upd_pending_o,
  output logic idle_o
);

  // placeholder until the unit body lands
  assign phy_cmd_o = '0;
  assign wd_start_o = '0;
  assign rd_fill_valid_o = '0;
  assign rd_fill_owner_o = '0;
  assign rd_fill_data_o = '0;
  assign mrr_valid_o = '0;
  assign mrr_data_o = '0;
  assign phy_upd_ack_o = '0;
  assign phy_retrain_ack_o = '0;
  assign upd_hold_o = '0;
  assign upd_pending_o = '0;
  assign idle_o = '0;

endmodule
