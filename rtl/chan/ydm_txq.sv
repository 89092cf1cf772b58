`include "ydm_assert.svh"

module ydm_txq
  import ydm_pkg::*;
#(
  parameter int unsigned RDQ_DEPTH = 64,
  parameter int unsigned WRQ_DEPTH = 48
) (
  input logic clk_i,
  input logic rst_ni,
  input sched_cfg_t sched_cfg_i,
  input logic ins_valid_i,
  input ins_req_t ins_i,
  output logic rdq_ok_o,
  output logic wrq_ok_o,
  input logic [NUM_BANKS-1:0] bank_open_i,
  input logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row_i,
  input slot_cmd_t [1:0] slot_i,
  input logic rd_pick_valid_i,
  input logic [RDQ_W-1:0] rd_pick_idx_i,
  input logic wr_pick_valid_i,
  input logic [WRQ_W-1:0] wr_pick_idx_i,
  output logic [RDQ_DEPTH-1:0] rd_valid_o,
  output logic [RDQ_DEPTH-1:0] rd_ready_o,
  output logic [RDQ_DEPTH-1:0] rd_hit_o,
  output logic [RDQ_DEPTH-1:0] rd_urgent_o,
  output dram_addr_t [RDQ_DEPTH-1:0] rd_addr_o,
  output rb_owner_t [RDQ_DEPTH-1:0] rd_owner_o,
  output logic [RDQ_DEPTH-1:0][SEQ_W-1:0] rd_seq_o,
  output logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older_o,
  output logic [WRQ_DEPTH-1:0] wr_valid_o,
  output logic [WRQ_DEPTH-1:0] wr_ready_o,
  output logic [WRQ_DEPTH-1:0] wr_hit_o,
  output logic [WRQ_DEPTH-1:0] wr_urgent_o,
  output dram_addr_t [WRQ_DEPTH-1:0] wr_addr_o,
  output logic [WRQ_DEPTH-1:0][SEQ_W-1:0] wr_seq_o,
  output logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older_o,
  output logic [WRQ_DEPTH-1:0] wr_cas_block_o,
  output logic [RDQ_W:0] rd_count_o,
  output logic [WRQ_W:0] wr_count_o,
  output logic ins_s1_valid_o,
  output logic [PORT_W-1:0] ins_s1_port_o,
  output logic wb_we_o,
  output logic [WRQ_W-1:0] wb_slot_o,
  output logic fwd_req_valid_o,
  output logic [WRQ_W-1:0] fwd_req_slot_o,
  output rb_owner_t fwd_req_owner_o,
  input logic fwd_req_ready_i,
  input logic fwd_done_i,
  input logic [WRQ_W-1:0] fwd_done_slot_i
);

  localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH);
  localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH);

  // placeholder until the unit body lands
  assign rdq_ok_o = '0;
  assign wrq_ok_o = '0;
  assign rd_valid_o = '0;
  assign rd_ready_o = '0;
  assign rd_hit_o = '0;
  assign rd_urgent_o = '0;
  assign rd_addr_o = '0;
  assign rd_owner_o = '0;
  assign rd_seq_o = '0;
  assign rd_older_o = '0;
  assign wr_valid_o = '0;
  assign wr_ready_o = '0;
  assign wr_hit_o = '0;
  assign wr_urgent_o = '0;
  assign wr_addr_o = '0;
  assign wr_seq_o = '0;
  assign wr_older_o = '0;
  assign wr_cas_block_o = '0;
  assign rd_count_o = '0;
  assign wr_count_o = '0;
  assign ins_s1_valid_o = '0;
  assign ins_s1_port_o = '0;
  assign wb_we_o = '0;
  assign wb_slot_o = '0;
  assign fwd_req_valid_o = '0;
  assign fwd_req_slot_o = '0;
  assign fwd_req_owner_o = '0;

endmodule
