`include "ydm_assert.svh"

module ydm_sched
  import ydm_pkg::*;
#(
  parameter int unsigned RDQ_DEPTH = 64,
  parameter int unsigned WRQ_DEPTH = 48
) (
  input logic clk_i,
  input logic rst_ni,
  input sched_cfg_t sched_cfg_i,
  input timing_set_t tset_i,
  input logic [RDQ_DEPTH-1:0] rd_valid_i,
  input logic [RDQ_DEPTH-1:0] rd_ready_i,
  input logic [RDQ_DEPTH-1:0] rd_hit_i,
  input logic [RDQ_DEPTH-1:0] rd_urgent_i,
  input dram_addr_t [RDQ_DEPTH-1:0] rd_addr_i,
  input rb_owner_t [RDQ_DEPTH-1:0] rd_owner_i,
  input logic [RDQ_DEPTH-1:0][SEQ_W-1:0] rd_seq_i,
  input logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older_i,
  input logic [WRQ_DEPTH-1:0] wr_valid_i,
  input logic [WRQ_DEPTH-1:0] wr_ready_i,
  input logic [WRQ_DEPTH-1:0] wr_hit_i,
  input logic [WRQ_DEPTH-1:0] wr_urgent_i,
  input dram_addr_t [WRQ_DEPTH-1:0] wr_addr_i,
  input logic [WRQ_DEPTH-1:0][SEQ_W-1:0] wr_seq_i,
  input logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older_i,
  input logic [WRQ_DEPTH-1:0] wr_cas_block_i,
  input logic [RDQ_W:0] rd_count_i,
  input logic [WRQ_W:0] wr_count_i,
  input logic fast_valid_i,
  input dram_addr_t fast_addr_i,
  input logic [NUM_BANKS-1:0] act_rdy_i,
  input logic [NUM_BANKS-1:0] rd_rdy_i,
  input logic [NUM_BANKS-1:0] wr_rdy_i,
  input logic [NUM_BANKS-1:0] pre_rdy_i,
  input logic [NUM_BANKS-1:0] refpb_rdy_i,
  input logic prea_rdy_i,
  input logic refab_rdy_i,
  input logic mr_rdy_i,
  input logic power_rdy_i,
  input logic [NUM_BANKS-1:0] bank_open_i,
  input logic [NUM_BANKS-1:0] bank_block_i,
  input logic maint_req_i,
  input phy_cmd_t maint_cmd_i,
  input logic maint_urgent_i,
  output logic maint_gnt_o,
  input logic seq_cmd_req_i,
  input phy_cmd_t seq_cmd_i,
  output logic seq_cmd_gnt_o,
  input logic hold_i,
  input logic drain_i,
  input logic upd_hold_i,
  output logic rd_pick_valid_o,
  output logic [RDQ_W-1:0] rd_pick_idx_o,
  output logic wr_pick_valid_o,
  output logic [WRQ_W-1:0] wr_pick_idx_o,
  output slot_cmd_t [1:0] slot_o,
  output logic [NUM_BANKS-1:0] hit_pending_o
);

  localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH);
  localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH);

  // placeholder until the unit body lands
  assign maint_gnt_o = '0;
  assign seq_cmd_gnt_o = '0;
  assign rd_pick_valid_o = '0;
  assign rd_pick_idx_o = '0;
  assign wr_pick_valid_o = '0;
  assign wr_pick_idx_o = '0;
  assign slot_o = '0;
  assign hit_pending_o = '0;

endmodule
