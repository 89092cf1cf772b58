`include "ydm_assert.svh"

module ydm_sched
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 64,
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH),
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input sched_cfg_t sched_cfg_i,
    // the timing engine's ready bits carry every spacing
    /* verilator lint_off UNUSEDSIGNAL */
    input timing_set_t tset_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
    input logic upd_prea_i,
    output logic rd_pick_valid_o,
    output logic [RDQ_W-1:0] rd_pick_idx_o,
    output logic wr_pick_valid_o,
    output logic [WRQ_W-1:0] wr_pick_idx_o,
    output slot_cmd_t [1:0] slot_o,
    output logic [NUM_BANKS-1:0] hit_pending_o
);

  localparam int unsigned SLOTS = 2;

  logic traffic_en;
  logic write_mode;

  assign traffic_en = !hold_i && !upd_hold_i;

  // stage 1, queue ready vectors
  logic [NUM_BANKS-1:0] rd_has, rd_hit_bank, rd_miss_bank, rd_urgent_miss, rd_urgent_hit;
  logic [NUM_BANKS-1:0] wr_has, wr_hit_bank, wr_miss_bank, wr_urgent_miss, wr_urgent_hit;
  logic [NUM_BANKS-1:0] urgent_miss;
  logic [RDQ_DEPTH-1:0] rd_cas_q, rd_act_q, rd_act_alt_q, rd_urgent_q;
  logic [WRQ_DEPTH-1:0] wr_cas_q, wr_act_q, wr_act_alt_q, wr_urgent_q;

  assign urgent_miss = rd_urgent_miss | wr_urgent_miss;

  ydm_sched_ready #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_ready (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (rd_valid_i),
      .ready_i      (rd_ready_i),
      .hit_i        (rd_hit_i),
      .urgent_i     (rd_urgent_i),
      .addr_i       (rd_addr_i),
      .cas_rdy_i    (rd_rdy_i),
      .act_rdy_i    (act_rdy_i),
      .bank_open_i  (bank_open_i),
      .bank_block_i (bank_block_i),
      .urgent_miss_i(urgent_miss),
      .other_has_i  (wr_has),
      .has_o        (rd_has),
      .hit_o        (rd_hit_bank),
      .miss_o       (rd_miss_bank),
      .urgent_miss_o(rd_urgent_miss),
      .urgent_hit_o (rd_urgent_hit),
      .cas_q_o      (rd_cas_q),
      .act_q_o      (rd_act_q),
      .act_alt_q_o  (rd_act_alt_q),
      .urgent_q_o   (rd_urgent_q)
  );

  ydm_sched_ready #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_ready (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (wr_valid_i),
      .ready_i      (wr_ready_i),
      .hit_i        (wr_hit_i),
      .urgent_i     (wr_urgent_i),
      .addr_i       (wr_addr_i),
      .cas_rdy_i    (wr_rdy_i),
      .act_rdy_i    (act_rdy_i),
      .bank_open_i  (bank_open_i),
      .bank_block_i (bank_block_i),
      .urgent_miss_i(urgent_miss),
      .other_has_i  (rd_has),
      .has_o        (wr_has),
      .hit_o        (wr_hit_bank),
      .miss_o       (wr_miss_bank),
      .urgent_miss_o(wr_urgent_miss),
      .urgent_hit_o (wr_urgent_hit),
      .cas_q_o      (wr_cas_q),
      .act_q_o      (wr_act_q),
      .act_alt_q_o  (wr_act_alt_q),
      .urgent_q_o   (wr_urgent_q)
  );

  // read and write modes
  ydm_sched_mode #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_mode (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .sched_cfg_i    (sched_cfg_i),
      .drain_i        (drain_i),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_i     (rd_ready_i),
      .rd_urgent_i    (rd_urgent_i),
      .rd_seq_i       (rd_seq_i),
      .rd_older_i     (rd_older_i),
      .wr_valid_i     (wr_valid_i),
      .wr_ready_i     (wr_ready_i),
      .wr_urgent_i    (wr_urgent_i),
      .wr_seq_i       (wr_seq_i),
      .wr_older_i     (wr_older_i),
      .rd_count_i     (rd_count_i),
      .wr_count_i     (wr_count_i),
      .rd_pick_valid_i(rd_pick_valid_o),
      .rd_pick_idx_i  (rd_pick_idx_o),
      .wr_pick_valid_i(wr_pick_valid_o),
      .wr_pick_idx_i  (wr_pick_idx_o),
      .write_mode_o   (write_mode)
  );

  // page policy
  logic [NUM_BANKS-1:0] slot_act_bank_q;
  logic [NUM_BANKS-1:0] slot_cas_bank_q;
  logic [NUM_BANKS-1:0] conflict_pre_q;
  logic [NUM_BANKS-1:0] close_ok;

  ydm_sched_page u_page (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sched_cfg_i   (sched_cfg_i),
      .act_i         (slot_act_bank_q),
      .cas_i         (slot_cas_bank_q),
      .conflict_pre_i(conflict_pre_q),
      .close_ok_o    (close_ok)
  );

  // stage 1, precharge requests per bank
  logic [NUM_BANKS-1:0] pre_urgent_d, pre_conflict_d, pre_close_d;
  logic [NUM_BANKS-1:0] pre_urgent_q, pre_conflict_q, pre_close_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic current_has;
      logic chosen_hit;
      logic chosen_miss;
      logic can_close;
      logic current_urgent_hit;
      logic other_urgent_hit;
      logic current_urgent_miss;
      current_has = write_mode ? wr_has[b] : rd_has[b];
      chosen_hit = (write_mode == current_has) ? wr_hit_bank[b] : rd_hit_bank[b];
      chosen_miss = (write_mode == current_has) ? wr_miss_bank[b] : rd_miss_bank[b];
      can_close = bank_open_i[b] && pre_rdy_i[b] && !bank_block_i[b];
      // an urgent hit keeps its row, except against an urgent miss that the current mode serves
      current_urgent_hit = write_mode ? wr_urgent_hit[b] : rd_urgent_hit[b];
      other_urgent_hit = write_mode ? rd_urgent_hit[b] : wr_urgent_hit[b];
      current_urgent_miss = write_mode ? wr_urgent_miss[b] : rd_urgent_miss[b];
      pre_urgent_d[b] = can_close && !current_urgent_hit &&
          (current_urgent_miss || (urgent_miss[b] && !other_urgent_hit));
      pre_conflict_d[b] = can_close && chosen_miss && !chosen_hit && !rd_urgent_hit[b] &&
          !wr_urgent_hit[b];
      pre_close_d[b] = can_close && close_ok[b] && !rd_hit_bank[b] && !wr_hit_bank[b] &&
          !rd_miss_bank[b] && !wr_miss_bank[b];
    end
  end

  // stage 1, timing bits
  logic [NUM_BANKS-1:0] act_rdy_q, rd_rdy_q, wr_rdy_q, pre_rdy_q, refpb_rdy_q, bank_open_q;
  logic prea_rdy_q, refab_rdy_q, mr_rdy_q, power_rdy_q;
  logic [NUM_BANKS-1:0] hit_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_urgent_q   <= '0;
      pre_conflict_q <= '0;
      pre_close_q    <= '0;
      act_rdy_q      <= '0;
      rd_rdy_q       <= '0;
      wr_rdy_q       <= '0;
      pre_rdy_q      <= '0;
      refpb_rdy_q    <= '0;
      bank_open_q    <= '0;
      prea_rdy_q     <= 1'b0;
      refab_rdy_q    <= 1'b0;
      mr_rdy_q       <= 1'b0;
      power_rdy_q    <= 1'b0;
      hit_pending_q  <= '0;
    end else begin
      pre_urgent_q   <= pre_urgent_d;
      pre_conflict_q <= pre_conflict_d;
      pre_close_q    <= pre_close_d;
      act_rdy_q      <= act_rdy_i;
      rd_rdy_q       <= rd_rdy_i;
      wr_rdy_q       <= wr_rdy_i;
      pre_rdy_q      <= pre_rdy_i;
      refpb_rdy_q    <= refpb_rdy_i;
      bank_open_q    <= bank_open_i;
      prea_rdy_q     <= prea_rdy_i;
      refab_rdy_q    <= refab_rdy_i;
      mr_rdy_q       <= mr_rdy_i;
      power_rdy_q    <= power_rdy_i;
      hit_pending_q  <= write_mode ? wr_hit_bank : rd_hit_bank;
    end
  end

  assign hit_pending_o = hit_pending_q;

  // commands on the slots in this cycle, seen by stage 2
  logic prev_cas_q, prev_act_q, prev_pre_q, prev_any_q, prev_global_q;
  logic [NUM_BANKS-1:0] prev_close_q, prev_bank_act_q, prev_bank_cas_q;
  logic prev_rd_q, prev_wr_q;
  logic [RDQ_W-1:0] prev_rd_idx_q;
  logic [WRQ_W-1:0] prev_wr_idx_q;
  slot_cmd_t [SLOTS-1:0] slot_d, slot_q;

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
  logic seq_ok;
  logic maint_ok;
  logic maint_per_bank;
  logic maint_refpb;
  logic maint_pre;
  logic maint_alone;
  logic [BANK_W-1:0] maint_bank;
  logic [NUM_BANKS-1:0] maint_bank_onehot;

  assign seq_ok = seq_cmd_req_i && cmd_ready(seq_cmd_i) && !upd_hold_i;

  // a retraining hold closes the open banks itself, because nothing else may issue under it
  phy_cmd_t upd_prea_cmd;
  logic upd_prea_ok;

  always_comb begin
    upd_prea_cmd = '0;
    upd_prea_cmd.valid = 1'b1;
    upd_prea_cmd.cmd = CMD_PREA;
  end

  assign upd_prea_ok = upd_hold_i && upd_prea_i && cmd_ready(upd_prea_cmd);
  assign maint_ok = maint_req_i && cmd_ready(maint_cmd_i) && !upd_hold_i && !seq_ok;
  assign maint_refpb = maint_cmd_i.cmd == CMD_REFPB;
  assign maint_pre = maint_cmd_i.cmd == CMD_PRE;
  assign maint_per_bank = maint_refpb || maint_pre;
  assign maint_alone = !maint_per_bank;
  assign maint_bank = {maint_cmd_i.bg, maint_cmd_i.ba};
  assign maint_bank_onehot = (maint_ok && maint_per_bank) ? NUM_BANKS'(1) << maint_bank : '0;

  // stage 2, masks from the commands on the slots
  logic [NUM_BANKS-1:0] cas_bank_block, act_bank_block, pre_bank_block;
  logic cas_allowed, act_allowed, pre_allowed;

  assign cas_bank_block = prev_close_q | prev_bank_act_q | bank_block_i | maint_bank_onehot;
  assign act_bank_block = prev_close_q | bank_block_i | maint_bank_onehot;
  assign pre_bank_block = prev_bank_act_q | prev_bank_cas_q | bank_block_i | maint_bank_onehot;
  assign cas_allowed = traffic_en && !prev_cas_q && !prev_global_q;
  assign act_allowed = traffic_en && !prev_act_q && !prev_global_q;
  assign pre_allowed = traffic_en && !prev_pre_q && !prev_global_q;

  logic [RDQ_DEPTH-1:0] rd_cas_cand, rd_act_cand, rd_just_issued;
  logic [WRQ_DEPTH-1:0] wr_cas_cand, wr_act_cand, wr_just_issued;

  always_comb begin
    for (int i = 0; i < RDQ_DEPTH; i++) begin
      logic [BANK_W-1:0] bank;
      logic present;
      bank = bank_of(rd_addr_i[i]);
      rd_just_issued[i] = prev_rd_q && (prev_rd_idx_q == RDQ_W'(i));
      present = rd_valid_i[i] && rd_ready_i[i] && !rd_just_issued[i];
      rd_cas_cand[i] = present && rd_cas_q[i] && rd_hit_i[i] && !cas_bank_block[bank] &&
          cas_allowed && !write_mode;
      rd_act_cand[i] = present && (write_mode ? rd_act_alt_q[i] : rd_act_q[i]) &&
          !rd_hit_i[i] && !act_bank_block[bank] && act_allowed;
    end
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      logic [BANK_W-1:0] bank;
      logic present;
      bank = bank_of(wr_addr_i[i]);
      wr_just_issued[i] = prev_wr_q && (prev_wr_idx_q == WRQ_W'(i));
      present = wr_valid_i[i] && wr_ready_i[i] && !wr_just_issued[i];
      wr_cas_cand[i] = present && wr_cas_q[i] && wr_hit_i[i] && !wr_cas_block_i[i] &&
          !cas_bank_block[bank] && cas_allowed && write_mode;
      wr_act_cand[i] = present && (write_mode ? wr_act_q[i] : wr_act_alt_q[i]) &&
          !wr_hit_i[i] && !act_bank_block[bank] && act_allowed;
    end
  end

  // stage 2, oldest picks
  logic rd_cas_valid, wr_cas_valid, rd_act_valid, wr_act_valid;
  logic [RDQ_DEPTH-1:0] rd_cas_onehot, rd_act_onehot;
  logic [WRQ_DEPTH-1:0] wr_cas_onehot, wr_act_onehot;
  logic [RDQ_W-1:0] rd_cas_idx;
  logic [WRQ_W-1:0] wr_cas_idx;
  // the activate goes out by address, so its index is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RDQ_W-1:0] rd_act_idx;
  logic [WRQ_W-1:0] wr_act_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  ydm_sched_pick #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_cas_pick (
      .cand_i  (rd_cas_cand),
      .urgent_i(rd_urgent_q),
      .older_i (rd_older_i),
      .valid_o (rd_cas_valid),
      .onehot_o(rd_cas_onehot),
      .idx_o   (rd_cas_idx)
  );

  ydm_sched_pick #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_cas_pick (
      .cand_i  (wr_cas_cand),
      .urgent_i(wr_urgent_q),
      .older_i (wr_older_i),
      .valid_o (wr_cas_valid),
      .onehot_o(wr_cas_onehot),
      .idx_o   (wr_cas_idx)
  );

  ydm_sched_pick #(
      .DEPTH(RDQ_DEPTH)
  ) u_rd_act_pick (
      .cand_i  (rd_act_cand),
      .urgent_i(rd_urgent_q),
      .older_i (rd_older_i),
      .valid_o (rd_act_valid),
      .onehot_o(rd_act_onehot),
      .idx_o   (rd_act_idx)
  );

  ydm_sched_pick #(
      .DEPTH(WRQ_DEPTH)
  ) u_wr_act_pick (
      .cand_i  (wr_act_cand),
      .urgent_i(wr_urgent_q),
      .older_i (wr_older_i),
      .valid_o (wr_act_valid),
      .onehot_o(wr_act_onehot),
      .idx_o   (wr_act_idx)
  );

  // picked addresses
  dram_addr_t rd_cas_addr, rd_act_addr, wr_cas_addr, wr_act_addr;
  rb_owner_t rd_cas_owner;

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
    for (int i = 0; i < WRQ_DEPTH; i++) begin
      wr_cas_addr |= wr_cas_onehot[i] ? wr_addr_i[i] : '0;
      wr_act_addr |= wr_act_onehot[i] ? wr_addr_i[i] : '0;
    end
  end

  // stage 2, fast activate for the arbiter's winner
  logic [BANK_W-1:0] fast_bank;
  logic fast_ok;
  logic act_any;
  logic use_fast;
  logic maint_yields;
  logic maint_go;

  assign fast_bank = bank_of(fast_addr_i);
  assign act_any = rd_act_valid || wr_act_valid;
  assign fast_ok = sched_cfg_i.fast_act_en && fast_valid_i && act_allowed && !seq_ok &&
      !bank_open_q[fast_bank] && !bank_block_i[fast_bank] && act_rdy_q[fast_bank] &&
      !prev_close_q[fast_bank];

  // below the urgent limit the fast activate goes ahead of a refresh it would collide with
  assign maint_yields = maint_refpb || maint_alone || (maint_bank == fast_bank);
  assign use_fast = fast_ok && !act_any && !(maint_ok && maint_urgent_i && maint_yields);
  assign maint_go = maint_ok && !(use_fast && maint_yields);

  // stage 2, precharge pick
  logic [NUM_BANKS-1:0] pre_mask;
  logic [NUM_BANKS-1:0] pre_urgent_req, pre_conflict_req, pre_close_req, pre_req;
  logic [NUM_BANKS-1:0] pre_gnt;
  logic [BANK_W-1:0] pre_bank;
  logic pre_from_conflict;

  assign pre_mask = pre_allowed ? ~pre_bank_block : '0;
  assign pre_urgent_req = pre_urgent_q & pre_mask;
  assign pre_conflict_req = pre_conflict_q & pre_mask;
  assign pre_close_req = pre_close_q & pre_mask;
  assign pre_from_conflict = (pre_urgent_req != '0) || (pre_conflict_req != '0);
  assign pre_req = (pre_urgent_req != '0) ? pre_urgent_req :
      ((pre_conflict_req != '0) ? pre_conflict_req : pre_close_req);

  // slot packing, maintenance then CAS then activate then precharge
  logic cas_valid, cas_write, act_valid, act_write, pre_valid;
  logic place_act, place_pre;
  dram_addr_t cas_addr, act_addr;
  logic [BANK_W-1:0] cas_bank;
  slot_cmd_t maint_slot, seq_slot, cas_slot, act_slot, pre_slot;

  assign cas_write = write_mode;
  assign cas_addr = cas_write ? wr_cas_addr : rd_cas_addr;
  assign cas_bank = bank_of(cas_addr);
  assign cas_valid = (cas_write ? wr_cas_valid : rd_cas_valid) && !seq_ok &&
      !(maint_go && maint_alone);

  // urgent activates of the other queue go ahead of ordinary ones of the current queue
  logic rd_act_urgent, wr_act_urgent;

  assign rd_act_urgent = (rd_act_cand & rd_urgent_q) != '0;
  assign wr_act_urgent = (wr_act_cand & wr_urgent_q) != '0;

  always_comb begin
    if (write_mode) begin
      act_write = wr_act_valid && !(rd_act_urgent && !wr_act_urgent);
    end else begin
      act_write = !rd_act_valid || (wr_act_urgent && !rd_act_urgent);
    end
  end
  assign act_addr = use_fast ? fast_addr_i : (act_write ? wr_act_addr : rd_act_addr);
  assign act_valid = (use_fast || act_any) && !seq_ok && !(maint_go && (maint_refpb || maint_alone));

  assign pre_valid = (pre_req != '0) && !seq_ok && !(maint_go && (maint_pre || maint_alone)) &&
      !(cas_valid && (pre_bank == cas_bank));

  assign place_act = act_valid && (32'(maint_go) + 32'(cas_valid) < SLOTS);
  assign place_pre = pre_valid && (32'(maint_go) + 32'(cas_valid) + 32'(act_valid) < SLOTS);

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
      cas_slot.slot = WRQ_IDX_W'(wr_cas_idx);
    end else begin
      cas_slot.owner = rd_cas_owner;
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
    used   = '0;
    if (seq_ok) begin
      slot_d[0] = seq_slot;
    end else if (upd_prea_ok) begin
      slot_d[0] = passed_cmd(upd_prea_cmd);
    end else begin
      // a granted NOP takes no slot
      if (maint_go && maint_slot.cmd.valid) begin
        slot_d[used[0]] = maint_slot;
        used = used + 1'b1;
      end
      if (cas_valid) begin
        slot_d[used[0]] = cas_slot;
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

  // grants and picks
  assign seq_cmd_gnt_o   = seq_ok;
  assign maint_gnt_o     = maint_go;
  assign rd_pick_valid_o = cas_valid && !cas_write;
  assign rd_pick_idx_o   = rd_cas_idx;
  assign wr_pick_valid_o = cas_valid && cas_write;
  assign wr_pick_idx_o   = wr_cas_idx;

  // slot register and the masks for the next pick
  logic prev_cas_d, prev_act_d, prev_pre_d, prev_any_d, prev_global_d;
  logic [NUM_BANKS-1:0] prev_close_d, prev_bank_act_d, prev_bank_cas_d;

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
      prev_cas_q      <= 1'b0;
      prev_act_q      <= 1'b0;
      prev_pre_q      <= 1'b0;
      prev_any_q      <= 1'b0;
      prev_global_q   <= 1'b0;
      prev_close_q    <= '0;
      prev_bank_act_q <= '0;
      prev_bank_cas_q <= '0;
      prev_rd_q       <= 1'b0;
      prev_rd_idx_q   <= '0;
      prev_wr_q       <= 1'b0;
      prev_wr_idx_q   <= '0;
      slot_act_bank_q <= '0;
      slot_cas_bank_q <= '0;
      conflict_pre_q  <= '0;
    end else begin
      slot_q          <= slot_d;
      prev_cas_q      <= prev_cas_d;
      prev_act_q      <= prev_act_d;
      prev_pre_q      <= prev_pre_d;
      prev_any_q      <= prev_any_d;
      prev_global_q   <= prev_global_d;
      prev_close_q    <= prev_close_d;
      prev_bank_act_q <= prev_bank_act_d & ~prev_close_d;
      prev_bank_cas_q <= prev_bank_cas_d;
      prev_rd_q       <= rd_pick_valid_o;
      prev_rd_idx_q   <= rd_pick_idx_o;
      prev_wr_q       <= wr_pick_valid_o;
      prev_wr_idx_q   <= wr_pick_idx_o;
      slot_act_bank_q <= (place_act ? NUM_BANKS'(1) << bank_of(act_addr) : '0);
      slot_cas_bank_q <= (cas_valid ? NUM_BANKS'(1) << cas_bank : '0);
      conflict_pre_q  <= (place_pre && pre_from_conflict) ? pre_gnt : '0;
    end
  end

  assign slot_o = slot_q;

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

  `YDM_ASSERT(one_cas_per_cycle_a, !(slot_cas[0] && slot_cas[1]))
  `YDM_ASSERT(one_act_per_cycle_a, !(slot_act[0] && slot_act[1]))
  `YDM_ASSERT(slot_one_filled_first_a, slot_q[1].cmd.valid |-> slot_q[0].cmd.valid)
  `YDM_ASSERT(pair_banks_differ_a,
              (slot_q[0].cmd.valid && slot_q[1].cmd.valid) |-> (slot_bank[0] != slot_bank[1]))
  `YDM_ASSERT(one_pick_a, !(rd_pick_valid_o && wr_pick_valid_o))
  `YDM_ASSERT(
      rd_pick_ready_a,
      rd_pick_valid_o |-> (rd_valid_i[rd_pick_idx_o] && rd_ready_i[rd_pick_idx_o] && rd_hit_i[rd_pick_idx_o]))
  `YDM_ASSERT(
      wr_pick_ready_a,
      wr_pick_valid_o |-> (wr_valid_i[wr_pick_idx_o] && wr_ready_i[wr_pick_idx_o] && wr_hit_i[wr_pick_idx_o] && !wr_cas_block_i[wr_pick_idx_o]))
  `YDM_ASSERT(rd_pick_onehot_a, $onehot0(rd_cas_onehot))
  `YDM_ASSERT(wr_pick_onehot_a, $onehot0(wr_cas_onehot))
  `YDM_ASSERT(no_command_in_update_a, (slot_q[0].cmd.valid || slot_q[1].cmd.valid) |-> !$past
                                      (upd_hold_i) || ($past(upd_prea_i)
                                      && (slot_q[0].cmd.cmd == CMD_PREA) && !slot_q[1].cmd.valid))
  `YDM_ASSERT(no_traffic_in_hold_a, $past(hold_i) |-> !(slot_cas[0] || slot_cas[1]) || $past
                                    (seq_ok || maint_go))
  `YDM_ASSERT(fast_bank_free_a, use_fast |-> !bank_block_i[fast_bank])

  // activates from the queues to one bank without a CAS to it
`ifdef YDM_ASSERT_ON
  // a row opened from the queues is closed before its CAS only for an urgent miss, a mode change,
  // a refresh or a precharge-all, which allow a few reopens and never a run of this length
  localparam logic [3:0] ACTS_WITHOUT_CAS = 4'd8;

  logic [NUM_BANKS-1:0] queue_act_bank_q;
  logic [NUM_BANKS-1:0][3:0] acts_without_cas_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_act_bank_q   <= '0;
      acts_without_cas_q <= '0;
    end else begin
      queue_act_bank_q <= (place_act && !use_fast) ? NUM_BANKS'(1) << bank_of(act_addr) : '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (slot_cas_bank_q[b]) begin
          acts_without_cas_q[b] <= '0;
        end else if (queue_act_bank_q[b] && (acts_without_cas_q[b] != '1)) begin
          acts_without_cas_q[b] <= acts_without_cas_q[b] + 1'b1;
        end
      end
    end
  end
`endif

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_act_check
    `YDM_ASSERT(acts_without_cas_a, acts_without_cas_q[b] <= ACTS_WITHOUT_CAS)
  end

endmodule
