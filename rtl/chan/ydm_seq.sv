`include "ydm_assert.svh"

module ydm_seq
  import ydm_pkg::*;
#(
  parameter int unsigned CHANNEL_INDEX = 0
) (
  input logic clk_i,
  input logic rst_ni,
  input logic [SEQ_DEPTH-1:0][31:0] seq_table_i,
  input logic [NUM_SEQ_ENTRIES-1:0][SEQ_IDX_W-1:0] seq_entry_pc_i,
  input power_cfg_t power_cfg_i,
  input refresh_cfg_t refresh_cfg_i,
  input timing_set_t tset_i,
  input logic start_i,
  input seq_entry_e entry_i,
  input logic [POINT_W-1:0] point_i,
  input logic join_release_i,
  output logic busy_o,
  output logic join_o,
  input logic chan_idle_i,
  input logic req_pending_i,
  input logic [7:0] refresh_debt_i,
  input logic maint_req_i,
  input logic upd_pending_i,
  input logic timing_idle_i,
  output logic cmd_req_o,
  output phy_cmd_t cmd_o,
  input logic cmd_gnt_i,
  output logic intake_block_o,
  output logic sched_hold_o,
  output logic sched_drain_o,
  output logic tset_load_o,
  output logic [POINT_W-1:0] tset_point_o,
  output power_e power_o,
  output logic phy_freq_req_o,
  output logic [POINT_W-1:0] phy_freq_point_o,
  output ratio_e phy_freq_ratio_o,
  input logic phy_freq_ack_i,
  output logic phy_init_start_o,
  input logic phy_init_done_i,
  output chan_status_t status_o
);

  // placeholder until the unit body lands
  assign busy_o = '0;
  assign join_o = '0;
  assign cmd_req_o = '0;
  assign cmd_o = '0;
  assign intake_block_o = '0;
  assign sched_hold_o = '0;
  assign sched_drain_o = '0;
  assign tset_load_o = '0;
  assign tset_point_o = '0;
  assign power_o = PWR_ACTIVE;
  assign phy_freq_req_o = '0;
  assign phy_freq_point_o = '0;
  assign phy_freq_ratio_o = RATIO_16;
  assign phy_init_start_o = '0;
  assign status_o = '0;

endmodule
