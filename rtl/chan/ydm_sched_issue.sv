`include "ydm_assert.svh"

module ydm_sched_issue
  import ydm_pkg::*;
#(
    parameter  int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W     = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic fast_act_en_i,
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
    input logic upd_hold_i,
    input logic upd_prea_i,
    input logic fast_valid_i,
    input dram_addr_t fast_addr_i,
    input logic [NUM_BANKS-1:0] fast_block_i,
    input logic queue_act_i,
    input logic [NUM_BANKS-1:0] cas_bank_i,
    input logic [NUM_BANKS-1:0] act_bank_i,

    // candidate masks for this cycle
    output logic [NUM_BANKS-1:0] cas_bank_block_o,
    output logic [NUM_BANKS-1:0] act_bank_block_o,
    output logic cas_allowed_o,
    output logic act_allowed_o,

    // picks of this cycle
    input logic write_mode_i,
    input logic act_write_i,
    input logic rd_cas_valid_i,
    input dram_addr_t rd_cas_addr_i,
    input rb_owner_t rd_cas_owner_i,
    input ecc_slot_t rd_cas_ecc_i,
    input logic wr_cas_valid_i,
    input dram_addr_t wr_cas_addr_i,
    input logic [WRQ_W-1:0] wr_cas_idx_i,
    input ecc_slot_t wr_cas_ecc_i,
    input logic rd_act_valid_i,
    input logic rd_act_urgent_i,
    input dram_addr_t rd_act_addr_i,
    input logic wr_act_valid_i,
    input logic wr_act_urgent_i,
    input dram_addr_t wr_act_addr_i,
    input logic [NUM_BANKS-1:0] pre_urgent_i,
    input logic [NUM_BANKS-1:0] pre_conflict_i,
    input logic [NUM_BANKS-1:0] pre_close_i,

    // issue
    output logic cas_valid_o,
    output slot_cmd_t [1:0] slot_o,
    output ecc_slot_t [1:0] ecc_slot_o,
    output logic [NUM_BANKS-1:0] act_bank_o,
    output logic act_for_write_o,
    output logic [NUM_BANKS-1:0] pre_bank_o,
    output logic pre_urgent_o,
    output logic [NUM_BANKS-1:0] cas_bank_o,
    output logic [NUM_BANKS-1:0] conflict_pre_o
);

  localparam int unsigned SLOTS = 2;

  logic traffic_en;

  assign traffic_en = !hold_i && !upd_hold_i;

  // timing bits of the previous cycle
  logic [NUM_BANKS-1:0] act_rdy_q, rd_rdy_q, wr_rdy_q, pre_rdy_q, refpb_rdy_q, bank_open_q;
  logic prea_rdy_q, refab_rdy_q, mr_rdy_q, power_rdy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_rdy_q   <= '0;
      rd_rdy_q    <= '0;
      wr_rdy_q    <= '0;
      pre_rdy_q   <= '0;
      refpb_rdy_q <= '0;
      bank_open_q <= '0;
      prea_rdy_q  <= 1'b0;
      refab_rdy_q <= 1'b0;
      mr_rdy_q    <= 1'b0;
      power_rdy_q <= 1'b0;
    end else begin
      act_rdy_q   <= act_rdy_i;
      rd_rdy_q    <= rd_rdy_i;
      wr_rdy_q    <= wr_rdy_i;
      pre_rdy_q   <= pre_rdy_i;
      refpb_rdy_q <= refpb_rdy_i;
      bank_open_q <= bank_open_i;
      prea_rdy_q  <= prea_rdy_i;
      refab_rdy_q <= refab_rdy_i;
      mr_rdy_q    <= mr_rdy_i;
      power_rdy_q <= power_rdy_i;
    end
  end

  // commands on the slots in this cycle
  logic prev_cas_q, prev_act_q, prev_pre_q, prev_any_q, prev_global_q;
  logic [NUM_BANKS-1:0] prev_close_q, prev_bank_act_q, prev_bank_cas_q;
  slot_cmd_t [SLOTS-1:0] slot_d, slot_q;
  ecc_slot_t [SLOTS-1:0] ecc_slot_d, ecc_slot_q;

  // timing check of a sequencer or maintenance command, which reads bank and type only
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cmd_ready(phy_cmd_t command);
    logic [BANK_W-1:0] bank;
    logic result;
    bank = {command.bg, command.ba};
    unique case (command.cmd)
      CMD_NOP: result = 1'b1;
      CMD_ACT: result = act_rdy_q[bank] && !prev_act_q && !prev_close_q[bank] && !prev_global_q;
      CMD_RD:
      result = rd_rdy_q[bank] && !prev_cas_q && !prev_close_q[bank] && !prev_bank_act_q[bank] &&
          !prev_global_q;
      CMD_WR:
      result = wr_rdy_q[bank] && !prev_cas_q && !prev_close_q[bank] && !prev_bank_act_q[bank] &&
          !prev_global_q;
      CMD_PRE:
      result = pre_rdy_q[bank] && !prev_pre_q && !prev_bank_act_q[bank] &&
          !prev_bank_cas_q[bank] && !prev_global_q;
      CMD_PREA: result = prea_rdy_q && !prev_pre_q && !prev_act_q && !prev_cas_q && !prev_global_q;
      CMD_REFPB: result = refpb_rdy_q[bank] && !prev_act_q && !prev_close_q[bank] && !prev_global_q;
      CMD_REFAB: result = refab_rdy_q && !prev_any_q;
      CMD_MRW, CMD_MRR, CMD_MPC: result = mr_rdy_q && !prev_any_q;
      // self-refresh entry also waits for tRP or tRPab, which the all-bank refresh bit carries
      CMD_SRE: result = power_rdy_q && refab_rdy_q && !prev_any_q;
      CMD_PDE, CMD_PDX, CMD_SRX: result = power_rdy_q && !prev_any_q;
      default: result = 1'b0;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 2, sequencer and maintenance
  logic seq_req;
  logic seq_ok;
  logic maint_ok;
  logic maint_per_bank;
  logic maint_refpb;
  logic maint_pre;
  logic maint_alone;
  logic maint_bank_clear;
  logic maint_ready;
  logic [BANK_W-1:0] maint_bank;
  logic [NUM_BANKS-1:0] maint_bank_onehot;

  // A sequencer request keeps every other source off the slots until it is granted, so the
  // candidate masks see the request flop and not the result of its timing check.
  assign seq_req = seq_cmd_req_i && !upd_hold_i;
  assign seq_ok  = seq_req && cmd_ready(seq_cmd_i);

  // a retraining hold closes the open banks itself, because nothing else may issue under it
  phy_cmd_t upd_prea_cmd;
  logic upd_prea_ok;

  always_comb begin
    upd_prea_cmd = '0;
    upd_prea_cmd.valid = 1'b1;
    upd_prea_cmd.cmd = CMD_PREA;
  end

  assign upd_prea_ok = upd_hold_i && upd_prea_i && cmd_ready(upd_prea_cmd);
  // A per-bank command waits while stage 1 holds a CAS candidate for its bank, and a precharge
  // also while it holds an activate candidate there, so no candidate needs a mask from the
  // maintenance timing check. A refresh never shares a cycle with an activate.
  assign maint_bank_clear = !(maint_per_bank && cas_bank_i[maint_bank]) &&
      !(maint_pre && act_bank_i[maint_bank]);
  assign maint_ready = cmd_ready(maint_cmd_i);
  assign maint_ok = maint_req_i && maint_ready && maint_bank_clear && !upd_hold_i && !seq_req;
  assign maint_refpb = maint_cmd_i.cmd == CMD_REFPB;
  assign maint_pre = maint_cmd_i.cmd == CMD_PRE;
  assign maint_per_bank = maint_refpb || maint_pre;
  assign maint_alone = !maint_per_bank;
  assign maint_bank = {maint_cmd_i.bg, maint_cmd_i.ba};
  assign maint_bank_onehot = (maint_ok && maint_per_bank) ? NUM_BANKS'(1) << maint_bank : '0;

  // An ACT placed in the cycle in which the refresh engine chose its urgent REFPB can open the
  // bank under the hold, and the REFPB then waits on the open bank while the hold keeps every
  // CAS and PRE of the queues out of it. The bank is closed here for the refresh.
  phy_cmd_t refresh_close_cmd;
  logic refresh_close_ready;
  logic refresh_close;

  always_comb begin
    refresh_close_cmd = maint_cmd_i;
    refresh_close_cmd.cmd = CMD_PRE;
  end

  assign refresh_close_ready = cmd_ready(refresh_close_cmd);
  assign refresh_close = maint_req_i && maint_urgent_i && maint_refpb && !upd_hold_i && !seq_req &&
      bank_open_i[maint_bank] && bank_block_i[maint_bank] && refresh_close_ready;

  // stage 2, masks from the commands on the slots
  logic [NUM_BANKS-1:0] cas_bank_block, act_bank_block, pre_bank_block;
  logic cas_allowed, act_allowed, pre_allowed;

  assign cas_bank_block_o = cas_bank_block;
  assign act_bank_block_o = act_bank_block;
  assign cas_allowed_o = cas_allowed;
  assign act_allowed_o = act_allowed;

  assign cas_bank_block = prev_close_q | prev_bank_act_q | bank_block_i;
  assign act_bank_block = prev_close_q | bank_block_i;
  assign pre_bank_block = prev_bank_act_q | prev_bank_cas_q | bank_block_i | maint_bank_onehot;
  assign cas_allowed = traffic_en && !prev_cas_q && !prev_global_q;
  assign act_allowed = traffic_en && !prev_act_q && !prev_global_q;
  assign pre_allowed = traffic_en && !prev_pre_q && !prev_global_q;

  // stage 2, fast activate for the arbiter's winner
  logic [BANK_W-1:0] fast_bank;
  logic fast_ok;
  logic act_any;
  logic use_fast;
  logic maint_yields;
  logic maint_go;

  assign fast_bank = bank_of(fast_addr_i);
  assign act_any = rd_act_valid_i || wr_act_valid_i;
  // The fast path opens a row only in read mode and not in a bank that a queued write or the
  // oldest urgent miss needs, so the row cannot be kept against them.
  assign fast_ok = fast_act_en_i && fast_valid_i && act_allowed && !seq_req &&
      !write_mode_i && !act_write_i && !fast_block_i[fast_bank] &&
      !bank_open_q[fast_bank] && !bank_block_i[fast_bank] && act_rdy_q[fast_bank] &&
      !prev_close_q[fast_bank];

  // Below the urgent limit the fast activate goes ahead of a refresh it would collide with. It
  // is taken only when stage 1 registered no activate candidate, so neither it nor the
  // maintenance grant waits for the activate picks.
  assign maint_yields = maint_refpb || maint_alone || (maint_bank == fast_bank);
  assign use_fast = fast_ok && !queue_act_i && !(maint_ok && maint_urgent_i && maint_yields);
  assign maint_go = maint_ok && !(use_fast && maint_yields);

  // stage 2, precharge pick
  logic [NUM_BANKS-1:0] pre_mask;
  logic [NUM_BANKS-1:0] pre_urgent_req, pre_conflict_req, pre_close_req, pre_req;
  logic [NUM_BANKS-1:0] pre_gnt;
  logic [BANK_W-1:0] pre_bank;
  logic pre_from_conflict;

  assign pre_mask = pre_allowed ? ~pre_bank_block : '0;
  assign pre_urgent_req = pre_urgent_i & pre_mask;
  assign pre_conflict_req = pre_conflict_i & pre_mask;
  assign pre_close_req = pre_close_i & pre_mask;
  assign pre_from_conflict = (pre_urgent_req != '0) || (pre_conflict_req != '0);
  assign pre_req = (pre_urgent_req != '0) ? pre_urgent_req :
      ((pre_conflict_req != '0) ? pre_conflict_req : pre_close_req);

  // slot packing, maintenance then CAS then activate then precharge
  logic cas_valid, cas_write, act_valid, act_write, pre_valid;
  logic place_act, place_pre;
  dram_addr_t cas_addr, act_addr;
  logic [BANK_W-1:0] cas_bank;
  slot_cmd_t maint_slot, seq_slot, cas_slot, act_slot, pre_slot;
  ecc_slot_t cas_ecc;

  assign cas_write = write_mode_i;
  assign cas_addr = cas_write ? wr_cas_addr_i : rd_cas_addr_i;
  assign cas_ecc = cas_write ? wr_cas_ecc_i : rd_cas_ecc_i;
  assign cas_bank = bank_of(cas_addr);
  assign cas_valid = (cas_write ? wr_cas_valid_i : rd_cas_valid_i) && !seq_req &&
      !(maint_go && maint_alone);

  // urgent activates of the other queue go ahead of ordinary ones of the current queue
  always_comb begin
    if (act_write_i) begin
      act_write = wr_act_valid_i && !(rd_act_urgent_i && !wr_act_urgent_i);
    end else begin
      act_write = !rd_act_valid_i || (wr_act_urgent_i && !rd_act_urgent_i);
    end
  end
  assign act_addr = use_fast ? fast_addr_i : (act_write ? wr_act_addr_i : rd_act_addr_i);
  assign act_valid = (use_fast || act_any) && !seq_req &&
      !(maint_go && (maint_refpb || maint_alone));

  assign pre_valid = (pre_req != '0) && !seq_req && !(maint_go && (maint_pre || maint_alone)) &&
      !refresh_close && !(cas_valid && (pre_bank == cas_bank));

  assign place_act = act_valid && (32'(maint_go || refresh_close) + 32'(cas_valid) < SLOTS);
  assign place_pre = pre_valid && (32'(maint_go || refresh_close) + 32'(cas_valid) +
      32'(act_valid) < SLOTS);

  ydm_rr_arb #(
      .N(NUM_BANKS)
  ) u_pre_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (pre_req),
      .advance_i(place_pre),
      .gnt_o    (pre_gnt),
      .gnt_idx_o(pre_bank)
  );

  function automatic slot_cmd_t bank_cmd(cmd_e command, dram_addr_t addr);
    slot_cmd_t result;
    result = '0;
    result.cmd.valid = 1'b1;
    result.cmd.cmd = command;
    result.cmd.bg = addr.bg;
    result.cmd.ba = addr.ba;
    result.cmd.row = addr.row;
    result.cmd.col = addr.col;
    return result;
  endfunction

  function automatic slot_cmd_t passed_cmd(phy_cmd_t command);
    slot_cmd_t result;
    result = '0;
    result.cmd = command;
    result.cmd.valid = command.cmd != CMD_NOP;
    return result;
  endfunction

  always_comb begin
    seq_slot   = passed_cmd(seq_cmd_i);
    maint_slot = passed_cmd(maint_cmd_i);
    cas_slot   = bank_cmd(cas_write ? CMD_WR : CMD_RD, cas_addr);
    if (cas_write) begin
      cas_slot.slot = WRQ_IDX_W'(wr_cas_idx_i);
    end else begin
      cas_slot.owner = rd_cas_owner_i;
    end
    // a check cas goes to the group's check piece in the same row
    if (cas_ecc.check) begin
      cas_slot.cmd.col = {{ECC_COLHI_W{1'b1}}, cas_addr.col[COL_W-1-:ECC_COLHI_W]};
    end
    act_slot = bank_cmd(CMD_ACT, act_addr);
    act_slot.cmd.col = '0;
    pre_slot = '0;
    pre_slot.cmd.valid = 1'b1;
    pre_slot.cmd.cmd = CMD_PRE;
    {pre_slot.cmd.bg, pre_slot.cmd.ba} = pre_bank;
  end

  logic [1:0] used;

  always_comb begin
    slot_d = '0;
    ecc_slot_d = '0;
    used = '0;
    if (seq_ok) begin
      slot_d[0] = seq_slot;
    end else if (upd_prea_ok) begin
      slot_d[0] = passed_cmd(upd_prea_cmd);
    end else begin
      // a granted NOP takes no slot
      if (maint_go && maint_slot.cmd.valid) begin
        slot_d[used[0]] = maint_slot;
        used = used + 1'b1;
      end else if (refresh_close) begin
        slot_d[used[0]] = passed_cmd(refresh_close_cmd);
        used = used + 1'b1;
      end
      if (cas_valid) begin
        slot_d[used[0]] = cas_slot;
        ecc_slot_d[used[0]] = cas_ecc;
        used = used + 1'b1;
      end
      if (place_act) begin
        slot_d[used[0]] = act_slot;
        used = used + 1'b1;
      end
      if (place_pre) begin
        slot_d[used[0]] = pre_slot;
      end
    end
  end

  // grants
  assign seq_cmd_gnt_o = seq_ok;
  assign maint_gnt_o   = maint_go;
  assign cas_valid_o   = cas_valid;

  // slot register and the masks for the next pick
  logic prev_cas_d, prev_act_d, prev_pre_d, prev_any_d, prev_global_d;
  logic [NUM_BANKS-1:0] prev_close_d, prev_bank_act_d, prev_bank_cas_d;
  logic [NUM_BANKS-1:0] act_bank_q, cas_bank_q, conflict_pre_q, pre_bank_q;
  logic act_for_write_q, pre_urgent_q;

  always_comb begin
    prev_cas_d = 1'b0;
    prev_act_d = 1'b0;
    prev_pre_d = 1'b0;
    prev_any_d = 1'b0;
    prev_global_d = 1'b0;
    prev_close_d = '0;
    prev_bank_act_d = '0;
    prev_bank_cas_d = '0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [BANK_W-1:0] bank;
      bank = {slot_d[s].cmd.bg, slot_d[s].cmd.ba};
      if (slot_d[s].cmd.valid) begin
        prev_any_d = 1'b1;
        unique case (slot_d[s].cmd.cmd)
          CMD_ACT: begin
            prev_act_d = 1'b1;
            prev_bank_act_d[bank] = 1'b1;
          end
          CMD_REFPB: begin
            prev_act_d = 1'b1;
            prev_bank_act_d[bank] = 1'b1;
            prev_close_d[bank] = 1'b1;
          end
          CMD_RD, CMD_WR: begin
            prev_cas_d = 1'b1;
            prev_bank_cas_d[bank] = 1'b1;
          end
          CMD_PRE: begin
            prev_pre_d = 1'b1;
            prev_close_d[bank] = 1'b1;
          end
          default: begin
            prev_global_d = 1'b1;
            prev_close_d  = '1;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q          <= '0;
      ecc_slot_q      <= '0;
      prev_cas_q      <= 1'b0;
      prev_act_q      <= 1'b0;
      prev_pre_q      <= 1'b0;
      prev_any_q      <= 1'b0;
      prev_global_q   <= 1'b0;
      prev_close_q    <= '0;
      prev_bank_act_q <= '0;
      prev_bank_cas_q <= '0;
      act_bank_q      <= '0;
      act_for_write_q <= 1'b0;
      cas_bank_q      <= '0;
      conflict_pre_q  <= '0;
      pre_bank_q      <= '0;
      pre_urgent_q    <= 1'b0;
    end else begin
      slot_q          <= slot_d;
      ecc_slot_q      <= ecc_slot_d;
      prev_cas_q      <= prev_cas_d;
      prev_act_q      <= prev_act_d;
      prev_pre_q      <= prev_pre_d;
      prev_any_q      <= prev_any_d;
      prev_global_q   <= prev_global_d;
      prev_close_q    <= prev_close_d;
      prev_bank_act_q <= prev_bank_act_d & ~prev_close_d;
      prev_bank_cas_q <= prev_bank_cas_d;
      act_bank_q      <= (place_act ? NUM_BANKS'(1) << bank_of(act_addr) : '0);
      act_for_write_q <= place_act && !use_fast && act_write;
      pre_bank_q      <= place_pre ? pre_gnt : '0;
      pre_urgent_q    <= place_pre && (pre_urgent_req != '0);
      cas_bank_q      <= (cas_valid ? NUM_BANKS'(1) << cas_bank : '0);
      conflict_pre_q  <= (place_pre && pre_from_conflict) ? pre_gnt : '0;
    end
  end

  assign slot_o = slot_q;
  assign ecc_slot_o = ecc_slot_q;
  assign act_bank_o = act_bank_q;
  assign act_for_write_o = act_for_write_q;
  assign pre_bank_o = pre_bank_q;
  assign pre_urgent_o = pre_urgent_q;
  assign cas_bank_o = cas_bank_q;
  assign conflict_pre_o = conflict_pre_q;

  // checks
`ifdef YDM_ASSERT_ON
  logic [1:0] slot_cas, slot_act;
  logic [1:0][BANK_W-1:0] slot_bank;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_decode
    assign slot_cas[s]  = slot_q[s].cmd.valid && (slot_q[s].cmd.cmd inside {CMD_RD, CMD_WR});
    assign slot_act[s]  = slot_q[s].cmd.valid && (slot_q[s].cmd.cmd inside {CMD_ACT, CMD_REFPB});
    assign slot_bank[s] = {slot_q[s].cmd.bg, slot_q[s].cmd.ba};
  end
`endif

  `YDM_ASSERT(ecc_on_cas_a,
              ((ecc_slot_q[0] == '0) || slot_cas[0]) && ((ecc_slot_q[1] == '0) || slot_cas[1]))
  `YDM_ASSERT(one_cas_per_cycle_a, !(slot_cas[0] && slot_cas[1]))
  `YDM_ASSERT(one_act_per_cycle_a, !(slot_act[0] && slot_act[1]))
  `YDM_ASSERT(slot_one_filled_first_a, slot_q[1].cmd.valid |-> slot_q[0].cmd.valid)
  `YDM_ASSERT(pair_banks_differ_a,
              (slot_q[0].cmd.valid && slot_q[1].cmd.valid) |-> (slot_bank[0] != slot_bank[1]))
  `YDM_ASSERT(no_command_in_update_a, (slot_q[0].cmd.valid || slot_q[1].cmd.valid) |-> !$past
                                      (upd_hold_i) || ($past(upd_prea_i)
                                      && (slot_q[0].cmd.cmd == CMD_PREA) && !slot_q[1].cmd.valid))
  `YDM_ASSERT(no_traffic_in_hold_a, $past(hold_i) |-> !(slot_cas[0] || slot_cas[1]) || $past
                                    (seq_ok || maint_go))
  `YDM_ASSERT(fast_bank_free_a, use_fast |-> !bank_block_i[fast_bank])
  `YDM_ASSERT(fast_without_queue_act_a, use_fast |-> !act_any)
  `YDM_ASSERT(seq_request_alone_a, seq_req |-> !(maint_go || cas_valid || act_valid || pre_valid))
  `YDM_ASSERT(maint_act_apart_a, (maint_go && maint_per_bank && place_act) |-> (bank_of(act_addr
                                 ) != maint_bank))
  `YDM_ASSERT(maint_cas_apart_a,
              (maint_go && maint_per_bank && cas_valid) |-> (cas_bank != maint_bank))

endmodule
