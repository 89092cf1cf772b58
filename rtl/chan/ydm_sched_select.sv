`include "ydm_assert.svh"

module ydm_sched_select
  import ydm_pkg::*;
#(
    parameter  int unsigned RDQ_DEPTH = 64,
    parameter  int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W     = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W     = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [RDQ_DEPTH-1:0] rd_valid_i,
    input logic [RDQ_DEPTH-1:0] rd_ready_i,
    input logic [RDQ_DEPTH-1:0] rd_hit_i,
    input dram_addr_t [RDQ_DEPTH-1:0] rd_addr_i,
    input rb_owner_t [RDQ_DEPTH-1:0] rd_owner_i,
    input logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older_i,
    input logic [RDQ_DEPTH-1:0] rd_cas_q_i,
    input logic [RDQ_DEPTH-1:0] rd_act_q_i,
    input logic [RDQ_DEPTH-1:0] rd_act_alt_q_i,
    input logic [RDQ_DEPTH-1:0] rd_urgent_q_i,
    input logic [RDQ_DEPTH-1:0] rd_oldest_q_i,
    input logic ecc_en_i,
    input logic [RDQ_DEPTH-1:0] rd_checked_i,
    input logic [RDQ_DEPTH-1:0][ECC_LINE_W-1:0] rd_ecc_line_i,
    input logic [RDQ_DEPTH-1:0] rd_own_check_i,
    input logic [RDQ_DEPTH-1:0][ECC_WORDS-1:0] rd_need_i,
    input logic [RDQ_DEPTH-1:0] rd_fill_i,
    input logic [WRQ_DEPTH-1:0] wr_valid_i,
    input logic [WRQ_DEPTH-1:0] wr_ready_i,
    input logic [WRQ_DEPTH-1:0] wr_hit_i,
    input dram_addr_t [WRQ_DEPTH-1:0] wr_addr_i,
    input logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older_i,
    input logic [WRQ_DEPTH-1:0] wr_cas_block_i,
    input logic [WRQ_DEPTH-1:0] wr_check_i,
    input logic [WRQ_DEPTH-1:0] wr_cas_q_i,
    input logic [WRQ_DEPTH-1:0] wr_act_q_i,
    input logic [WRQ_DEPTH-1:0] wr_act_alt_q_i,
    input logic [WRQ_DEPTH-1:0] wr_urgent_q_i,
    input logic [WRQ_DEPTH-1:0] wr_oldest_q_i,
    input logic prev_rd_i,
    input logic [RDQ_W-1:0] prev_rd_idx_i,
    input logic prev_wr_i,
    input logic [WRQ_W-1:0] prev_wr_idx_i,
    input logic [NUM_BANKS-1:0] cas_bank_block_i,
    input logic [NUM_BANKS-1:0] act_bank_block_i,
    input logic cas_allowed_i,
    input logic act_allowed_i,
    input logic write_mode_i,
    input logic act_write_i,
    output logic rd_cas_valid_o,
    output logic [RDQ_W-1:0] rd_cas_idx_o,
    output dram_addr_t rd_cas_addr_o,
    output rb_owner_t rd_cas_owner_o,
    output ecc_slot_t rd_cas_ecc_o,
    output logic wr_cas_valid_o,
    output logic [WRQ_W-1:0] wr_cas_idx_o,
    output dram_addr_t wr_cas_addr_o,
    output logic wr_cas_check_o,
    output logic rd_act_valid_o,
    output dram_addr_t rd_act_addr_o,
    output logic rd_act_urgent_o,
    output logic wr_act_valid_o,
    output dram_addr_t wr_act_addr_o,
    output logic wr_act_urgent_o
);

  // candidates masked by the commands on the slots
  logic [RDQ_DEPTH-1:0] rd_cas_cand, rd_act_cand, rd_just_issued;
  logic [WRQ_DEPTH-1:0] wr_cas_cand, wr_act_cand, wr_just_issued;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic [BANK_W-1:0] bank;
      logic present;
      bank = bank_of(rd_addr_i[i]);
      rd_just_issued[i] = prev_rd_i && (prev_rd_idx_i == RDQ_W'(i));
      present = rd_valid_i[i] && rd_ready_i[i] && !rd_just_issued[i];
      rd_cas_cand[i] = present && rd_cas_q_i[i] && rd_hit_i[i] && !cas_bank_block_i[bank] &&
          cas_allowed_i && !write_mode_i;
      rd_act_cand[i] = present && (act_write_i ? rd_act_alt_q_i[i] : rd_act_q_i[i]) &&
          !rd_hit_i[i] && !act_bank_block_i[bank] && act_allowed_i;
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      logic [BANK_W-1:0] bank;
      logic present;
      bank = bank_of(wr_addr_i[i]);
      wr_just_issued[i] = prev_wr_i && (prev_wr_idx_i == WRQ_W'(i));
      present = wr_valid_i[i] && wr_ready_i[i] && !wr_just_issued[i];
      wr_cas_cand[i] = present && wr_cas_q_i[i] && wr_hit_i[i] && !wr_cas_block_i[i] &&
          !cas_bank_block_i[bank] && cas_allowed_i && write_mode_i;
      wr_act_cand[i] = present && (act_write_i ? wr_act_q_i[i] : wr_act_alt_q_i[i]) &&
          !wr_hit_i[i] && !act_bank_block_i[bank] && act_allowed_i;
    end
  end

  // Urgent entries rank ahead of the others and the age matrix orders each group. The rank is
  // formed from registered state beside stage 2, so the pick waits on no reduction of the
  // candidates.
  logic [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_rank;
  logic [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_rank;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_rank[i] = rd_urgent_q_i[i] ? (rd_urgent_q_i & rd_older_i[i]) :
          (rd_urgent_q_i | rd_older_i[i]);
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_rank[i] = wr_urgent_q_i[i] ? (wr_urgent_q_i & wr_older_i[i]) :
          (wr_urgent_q_i | wr_older_i[i]);
    end
  end

  // first picks
  logic rd_cas_valid, wr_cas_valid, rd_act_valid, wr_act_valid;
  logic [RDQ_DEPTH-1:0] rd_cas_onehot, rd_act_onehot;
  logic [WRQ_DEPTH-1:0] wr_cas_onehot, wr_act_onehot;
  // the activate goes out by address, so its index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RDQ_W-1:0] rd_act_idx;
  logic [WRQ_W-1:0] wr_act_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  ydm_sched_pick #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_cas_pick (
      .cand_i  (rd_cas_cand),
      .rank_i  (rd_rank),
      .valid_o (rd_cas_valid),
      .onehot_o(rd_cas_onehot),
      .idx_o   (rd_cas_idx_o)
  );

  ydm_sched_pick #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_cas_pick (
      .cand_i  (wr_cas_cand),
      .rank_i  (wr_rank),
      .valid_o (wr_cas_valid),
      .onehot_o(wr_cas_onehot),
      .idx_o   (wr_cas_idx_o)
  );

  ydm_sched_pick #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_act_pick (
      .cand_i  (rd_act_cand),
      .rank_i  (rd_rank),
      .valid_o (rd_act_valid),
      .onehot_o(rd_act_onehot),
      .idx_o   (rd_act_idx)
  );

  ydm_sched_pick #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_act_pick (
      .cand_i  (wr_act_cand),
      .rank_i  (wr_rank),
      .valid_o (wr_act_valid),
      .onehot_o(wr_act_onehot),
      .idx_o   (wr_act_idx)
  );

  // picked addresses
  dram_addr_t rd_cas_addr, rd_act_addr, wr_cas_addr, wr_act_addr;
  rb_owner_t rd_cas_owner;
  logic wr_cas_check;

  always_comb begin
    rd_cas_addr  = '0;
    rd_act_addr  = '0;
    rd_cas_owner = '0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_cas_addr |= rd_cas_onehot[i] ? rd_addr_i[i] : '0;
      rd_act_addr |= rd_act_onehot[i] ? rd_addr_i[i] : '0;
      rd_cas_owner |= rd_cas_onehot[i] ? rd_owner_i[i] : '0;
    end
    wr_cas_addr = '0;
    wr_act_addr = '0;
    wr_cas_check = 1'b0;
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_cas_addr |= wr_cas_onehot[i] ? wr_addr_i[i] : '0;
      wr_cas_check |= wr_cas_onehot[i] && wr_check_i[i];
      wr_act_addr |= wr_act_onehot[i] ? wr_addr_i[i] : '0;
    end
  end

  // A picked read without its check bytes issues a check rd and stays queued. The entry bits
  // are read here and not from stage 1, so a check rd of the group decided two cycles ago
  // already turns this pick into a data rd.
  logic rd_cas_checked, rd_cas_own;
  logic [ECC_LINE_W-1:0] rd_cas_line;
  logic [ ECC_WORDS-1:0] rd_cas_need;
  logic rd_cas_fill;

  always_comb begin
    rd_cas_checked = 1'b0;
    rd_cas_own = 1'b0;
    rd_cas_line = '0;
    rd_cas_need = '0;
    rd_cas_fill = 1'b0;
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      rd_cas_checked |= rd_cas_onehot[i] && rd_checked_i[i];
      rd_cas_own |= rd_cas_onehot[i] && rd_own_check_i[i];
      rd_cas_line |= rd_cas_onehot[i] ? rd_ecc_line_i[i] : '0;
      rd_cas_need |= rd_cas_onehot[i] ? rd_need_i[i] : '0;
      rd_cas_fill |= rd_cas_onehot[i] && rd_fill_i[i];
    end
  end

  always_comb begin
    rd_cas_ecc_o = '0;
    if (ecc_en_i && rd_cas_valid) begin
      if (rd_cas_checked) begin
        rd_cas_ecc_o.hit  = !rd_cas_own;
        rd_cas_ecc_o.line = rd_cas_line;
        rd_cas_ecc_o.need = rd_cas_need;
        rd_cas_ecc_o.fill = rd_cas_fill;
      end else begin
        rd_cas_ecc_o.check = 1'b1;
      end
    end
  end

  // the activate of the oldest urgent entry goes ahead of the other queue's
  assign rd_act_urgent_o = (rd_act_cand & rd_oldest_q_i) != '0;
  assign wr_act_urgent_o = (wr_act_cand & wr_oldest_q_i) != '0;

  assign rd_cas_valid_o  = rd_cas_valid;
  assign rd_cas_addr_o   = rd_cas_addr;
  assign rd_cas_owner_o  = rd_cas_owner;
  assign wr_cas_valid_o  = wr_cas_valid;
  assign wr_cas_addr_o   = wr_cas_addr;
  assign wr_cas_check_o  = wr_cas_check;
  assign rd_act_valid_o  = rd_act_valid;
  assign rd_act_addr_o   = rd_act_addr;
  assign wr_act_valid_o  = wr_act_valid;
  assign wr_act_addr_o   = wr_act_addr;

  // checks
  `YDM_ASSERT(rd_pick_onehot_a, $onehot0(rd_cas_onehot))
  `YDM_ASSERT(wr_pick_onehot_a, $onehot0(wr_cas_onehot))
  `YDM_ASSERT(rd_act_onehot_a, $onehot0(rd_act_onehot))
  `YDM_ASSERT(wr_act_onehot_a, $onehot0(wr_act_onehot))
  `YDM_ASSERT(rd_pick_found_a, rd_cas_valid |-> (rd_cas_onehot != '0))
  `YDM_ASSERT(wr_pick_found_a, wr_cas_valid |-> (wr_cas_onehot != '0))
  `YDM_ASSERT(rd_act_found_a, rd_act_valid |-> (rd_act_onehot != '0))
  `YDM_ASSERT(wr_act_found_a, wr_act_valid |-> (wr_act_onehot != '0))
  `YDM_ASSERT(rd_urgent_first_a,
              ((rd_cas_cand & rd_urgent_q_i) != '0) |-> ((rd_cas_onehot & rd_urgent_q_i) != '0))
  `YDM_ASSERT(wr_urgent_first_a,
              ((wr_cas_cand & wr_urgent_q_i) != '0) |-> ((wr_cas_onehot & wr_urgent_q_i) != '0))

endmodule
