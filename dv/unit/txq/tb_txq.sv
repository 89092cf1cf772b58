`include "ydm_assert.svh"

module tb_txq
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    // the fill inputs are used only by the benches that drive them
    parameter bit FILLS = 1'b0,
    localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input sched_cfg_t sched_cfg_i,
    input logic ecc_en_i,
    input logic ecc_wr_ready_i,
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
    output logic [WRQ_DEPTH-1:0] wr_check_o,
    output logic [WRQ_DEPTH-1:0] wr_gather_o,
    output logic [RDQ_W:0] rd_count_o,
    output logic [WRQ_W:0] wr_count_o,
    output logic ins_s1_valid_o,
    output logic [PORT_W-1:0] ins_s1_port_o,
    output logic wb_we_o,
    output logic wb_merge_o,
    output logic [WRQ_W-1:0] wb_slot_o,
    output logic fwd_req_valid_o,
    output logic [WRQ_W-1:0] fwd_req_slot_o,
    output rb_owner_t fwd_req_owner_o,
    input logic fwd_req_ready_i,
    input logic fwd_done_i,
    input logic [WRQ_W-1:0] fwd_done_slot_i,
    input logic fill_ins,
    input logic [PIECE_BYTES-1:0] fill_need,
    input logic fill_done,
    input logic [WRQ_W-1:0] fill_done_slot,
    output logic [ECC_WORDS-1:0] fwd_req_need_o,
    output logic [RDQ_DEPTH-1:0] rd_fill_o
);

  // Hold the queues in reset until the first falling clock edge. Verilator may see a rising
  // edge at time zero from the random initial clock, before cocotb can drive the reset.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always @(negedge clk_i) armed <= 1'b1;

  // ages run in every cycle here
  logic age_stop_i;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [WRQ_DEPTH-1:0] wr_held_on_o;
  /* verilator lint_on UNUSEDSIGNAL */

  assign age_stop_i = 1'b0;

  // no cache in this bench, every read pick is a data RD
  logic rd_pick_check_i;
  logic ecc_hit_i;
  logic [ECC_LINE_W-1:0] ecc_line_i;
  logic ecc_free_i;
  ecc_alloc_t ecc_alloc_i;
  ecc_alloc_t ecc_prev_i;
  logic ecc_evict_i;
  logic [ECC_LINE_W-1:0] ecc_victim_i;
  /* verilator lint_off UNUSEDSIGNAL */
  ecc_group_t ecc_group_o;
  logic [RDQ_DEPTH-1:0] rd_checked_o;
  logic [RDQ_DEPTH-1:0][ECC_LINE_W-1:0] rd_ecc_line_o;
  logic [RDQ_DEPTH-1:0] rd_own_check_o;
  logic [RDQ_DEPTH-1:0][ECC_WORDS-1:0] rd_need_o;
  logic ecc_keep_o;
  logic [ECC_LINE_W-1:0] ecc_keep_line_o;
  /* verilator lint_on UNUSEDSIGNAL */

  // partial writes make fills only in the benches that drive them
  logic ins_fill_i;
  logic [PIECE_BYTES-1:0] ins_need_i;
  logic fill_done_i;
  logic [WRQ_W-1:0] fill_done_slot_i;

  assign ins_fill_i = FILLS && fill_ins;
  assign ins_need_i = ins_fill_i ? fill_need : ins_i.mask;
  assign fill_done_i = FILLS && fill_done;
  assign fill_done_slot_i = fill_done_slot;

  assign rd_pick_check_i = 1'b0;
  assign ecc_hit_i = 1'b0;
  assign ecc_line_i = '0;
  assign ecc_free_i = 1'b1;
  assign ecc_alloc_i = '0;
  assign ecc_prev_i = '0;
  assign ecc_evict_i = 1'b0;
  assign ecc_victim_i = '0;

  ydm_txq #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_dut (
      .rst_ni(rst_ni && armed),
      .*
  );

  // fill-pending writes
  `YDM_ASSERT_CLK(fill_not_issued_a, !(wr_pick_valid_i && u_dut.u_wr.fill_o[wr_pick_idx_i]), clk_i,
                  rst_ni && armed)
  `YDM_ASSERT_CLK(fill_not_forwarded_a, !(fwd_req_valid_o && u_dut.u_wr.fill_o[fwd_req_slot_o]),
                  clk_i, rst_ni && armed)
  `YDM_ASSERT_CLK(fill_not_merged_a, !(wb_merge_o && u_dut.u_wr.fill_o[wb_slot_o]), clk_i,
                  rst_ni && armed)

endmodule
