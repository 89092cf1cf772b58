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
    input logic read_near_i,
    input logic init_done_i,
    input power_e power_i,
    input logic seq_busy_i,
    input logic pd_wait_i,
    input logic due_only_i,
    input logic mrr_valid_i,
    input logic [MR_DATA_W-1:0] mrr_data_i,
    output logic maint_req_o,
    output phy_cmd_t maint_cmd_o,
    output logic maint_urgent_o,
    input logic maint_gnt_i,
    output logic [NUM_BANKS-1:0] bank_block_o,
    output logic act_block_o,
    output logic [7:0] debt_o,
    output logic limit_o,
    output logic limit_low_o,
    output logic maint_due_o
);

  localparam int unsigned DEBT_W = 10;
  localparam int unsigned TIMER_W = 24;
  localparam int unsigned MRR_CNT_W = 3;
  localparam int unsigned GAP_CYCLES = 2;
  localparam int unsigned READ_HOLD_W = 3;
  localparam logic [READ_HOLD_W-1:0] READ_HOLD_MAX = 3'd6;
  localparam logic signed [DEBT_W-1:0] REFAB_CREDIT = 10'sd16;
  localparam int unsigned MR_WAIT_W = 4;
  localparam logic [MR_WAIT_W-1:0] MR_BLOCK_AFTER = 4'd8;
  localparam int unsigned MR_SPACE_W = 8;
  localparam int unsigned MR_BURST_W = 3;
  localparam logic [MR_BURST_W-1:0] MR_BURST_MAX = '1;

  typedef enum logic [1:0] {
    REQ_IDLE,
    REQ_ON,
    REQ_GAP
  } req_state_e;

  // settings
  logic enable;
  logic per_bank;
  logic signed [DEBT_W-1:0] postpone_limit;
  logic signed [DEBT_W-1:0] pullin_floor;

  assign enable = refresh_cfg_i.enable;
  assign postpone_limit = DEBT_W'(refresh_cfg_i.postpone_limit);
  assign pullin_floor = -DEBT_W'(refresh_cfg_i.pullin_limit);

  // commands issued this cycle
  logic [NUM_BANKS-1:0] refpb_seen;
  logic [1:0] refpb_count;
  logic [1:0] refab_count;
  logic [1:0] mrr_count;

  always_comb begin
    refpb_seen  = '0;
    refpb_count = '0;
    refab_count = '0;
    mrr_count   = '0;
    for (int s = 0; s < 2; s++) begin
      if (slot_i[s].cmd.valid) begin
        unique case (slot_i[s].cmd.cmd)
          CMD_REFPB: begin
            refpb_seen[{slot_i[s].cmd.bg, slot_i[s].cmd.ba}] = 1'b1;
            refpb_count += 2'd1;
          end
          CMD_REFAB: refab_count += 2'd1;
          CMD_MRR:   mrr_count += 2'd1;
          default:   ;
        endcase
      end
    end
  end

  logic refab_seen;
  assign refab_seen = (refab_count != '0);

  // credit, debt and bank ages
  logic signed [DEBT_W-1:0] debt;
  logic urgent_debt;
  logic limit;
  logic repay_all;
  logic refresh_ending;
  logic fallback;
  logic [NUM_BANKS-1:0] forced;
  logic [NUM_BANKS-1:0] aged;
  logic [NUM_BANKS-1:0] round_done;
  logic [NUM_BANKS-1:0] in_refresh;
  logic [2:0] derate_shift_q;

  ydm_refresh_credit #(
      .DEBT_W(DEBT_W)
  ) u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .refresh_cfg_i (refresh_cfg_i),
      .tset_i        (tset_i),
      .init_done_i   (init_done_i),
      .power_i       (power_i),
      .derate_shift_i(derate_shift_q),
      .refpb_seen_i  (refpb_seen),
      .refpb_count_i (refpb_count),
      .refab_count_i (refab_count),
      .debt_o        (debt),
      .urgent_o      (urgent_debt),
      .limit_low_o   (limit_low_o),
      .limit_o       (limit),
      .per_bank_o    (per_bank),
      .repay_all_o   (repay_all),
      .fallback_o    (fallback),
      .forced_o      (forced),
      .aged_o        (aged),
      .round_done_o  (round_done),
      .in_refresh_o  (in_refresh),
      .refresh_ending_o(refresh_ending)
  );

  assign debt_o = (debt < 0) ? 8'd0 : debt[7:0];
  assign limit_o = limit;

  // periodic temperature read and calibration
  logic [TIMER_W-1:0] temp_timer_q;
  logic [TIMER_W-1:0] cal_timer_q;
  logic temp_due_q;
  logic cal_due_q;
  logic temp_granted;
  logic cal_granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      temp_timer_q <= '0;
      cal_timer_q <= '0;
      temp_due_q <= 1'b0;
      cal_due_q <= 1'b0;
    end else begin
      if (!refresh_cfg_i.temp_enable) begin
        temp_timer_q <= refresh_cfg_i.temp_interval;
        temp_due_q   <= 1'b0;
      end else if (temp_timer_q <= TIMER_W'(1)) begin
        temp_timer_q <= refresh_cfg_i.temp_interval;
        temp_due_q   <= 1'b1;
      end else begin
        temp_timer_q <= temp_timer_q - 1'b1;
        if (temp_granted) begin
          temp_due_q <= 1'b0;
        end
      end
      if (!refresh_cfg_i.cal_enable) begin
        cal_timer_q <= refresh_cfg_i.cal_interval;
        cal_due_q   <= 1'b0;
      end else if (cal_timer_q <= TIMER_W'(1)) begin
        cal_timer_q <= refresh_cfg_i.cal_interval;
        cal_due_q   <= 1'b1;
      end else begin
        cal_timer_q <= cal_timer_q - 1'b1;
        if (cal_granted) begin
          cal_due_q <= 1'b0;
        end
      end
    end
  end

  assign maint_due_o = temp_due_q || cal_due_q;

  // A due temperature read or calibration waits behind one refresh at most. Once a refresh
  // has been issued while it is due, or was running when it fell due, it goes ahead of every
  // refresh. Refreshes are not starved by a short interval, because each due read lets one by.
  logic mr_due;
  logic mr_fell_due;
  logic mr_first_q;
  logic mr_due_q;
  logic refresh_granted;

  // Temperature reads and calibrations count as reads, so at an interval shorter than tRTW
  // they would hold off every write for good. After eight of them within tRTW of each other,
  // the next one waits until tRTW after the last, which lets a write through.
  logic [MR_SPACE_W-1:0] mr_space_q;
  logic [MR_BURST_W-1:0] mr_burst_q;

  assign mr_due = (temp_due_q || cal_due_q) && !due_only_i
      && !((mr_burst_q == MR_BURST_MAX) && (mr_space_q != '0));
  assign mr_fell_due = (temp_due_q || cal_due_q) && !mr_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mr_first_q <= 1'b0;
      mr_due_q <= 1'b0;
      mr_space_q <= '0;
      mr_burst_q <= '0;
    end else begin
      if (temp_granted || cal_granted) begin
        mr_space_q <= tset_i.t_rtw;
        if (mr_space_q == '0) begin
          mr_burst_q <= '0;
        end else if (mr_burst_q != MR_BURST_MAX) begin
          mr_burst_q <= mr_burst_q + 1'b1;
        end
      end else if (mr_space_q != '0) begin
        mr_space_q <= mr_space_q - 1'b1;
      end
      mr_due_q <= temp_due_q || cal_due_q;
      if (!temp_due_q && !cal_due_q) begin
        mr_first_q <= 1'b0;
      end else if (refresh_granted || (mr_fell_due && (in_refresh != '0))) begin
        mr_first_q <= 1'b1;
      end
    end
  end

  // temperature result, found by counting the mode-register reads ahead of ours
  logic [MRR_CNT_W-1:0] mrr_inflight_q;
  logic [MRR_CNT_W-1:0] mrr_inflight_d;
  logic [MRR_CNT_W-1:0] temp_skip_q;
  logic temp_wait_q;
  logic [MR_DATA_W-1:0] temp_field;

  assign mrr_inflight_d = mrr_inflight_q + MRR_CNT_W'(mrr_count) - MRR_CNT_W'(mrr_valid_i);
  assign temp_field = (mrr_data_i & refresh_cfg_i.temp_mask) >> refresh_cfg_i.temp_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrr_inflight_q <= '0;
      temp_skip_q <= '0;
      temp_wait_q <= 1'b0;
      derate_shift_q <= '0;
    end else begin
      mrr_inflight_q <= mrr_inflight_d;
      if (temp_granted) begin
        temp_wait_q <= 1'b1;
        temp_skip_q <= mrr_inflight_d;
      end else if (temp_wait_q && mrr_valid_i) begin
        if (temp_skip_q == '0) begin
          temp_wait_q <= 1'b0;
        end else begin
          temp_skip_q <= temp_skip_q - 1'b1;
        end
      end
      // data that arrives in the grant cycle of the next read is still used
      if (temp_wait_q && mrr_valid_i && (temp_skip_q == '0)) begin
        derate_shift_q <= refresh_cfg_i.derate[temp_field[2:0]];
      end
      if (!refresh_cfg_i.temp_enable) begin
        derate_shift_q <= '0;
      end
    end
  end

  // bank choice
  function automatic logic [BANK_W:0] first_bank(logic [NUM_BANKS-1:0] pool);
    logic [BANK_W:0] pick;
    pick = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (pool[b]) begin
        pick = {1'b1, BANK_W'(b)};
      end
    end
    return pick;
  endfunction

  logic [NUM_BANKS-1:0] pending_hits;
  logic [NUM_BANKS-1:0] closed_free;
  logic [NUM_BANKS-1:0] open_free;
  logic [NUM_BANKS-1:0] round_pool;
  logic [NUM_BANKS-1:0] owed_forced;
  logic [NUM_BANKS-1:0] urgent_pool;
  logic [BANK_W:0] urgent_pick;
  logic [BANK_W:0] closed_pick;
  logic [BANK_W:0] open_pick;

  // at the switch join the queues are held for the precharge-all, so their hits do not count
  assign pending_hits = due_only_i ? '0 : hit_pending_i;
  assign closed_free = ~bank_open_i & ~pending_hits & ~in_refresh;
  assign open_free   = bank_open_i & ~pending_hits & ~in_refresh;
  assign round_pool  = ~round_done & ~in_refresh;
  // forced banks that the round still owes go first, because a REFPB to a bank already
  // refreshed in the round does not count toward it and the banks still owed fall behind
  assign owed_forced = forced & round_pool;
  assign urgent_pool = (owed_forced != '0) ? owed_forced : ((forced != '0) ? forced : round_pool);
  assign closed_pick = first_bank(round_pool & closed_free);
  assign open_pick   = first_bank(round_pool & open_free);

  // at the limit, banks older than a round go first, so fewer of them reach their deadline together
  logic [NUM_BANKS-1:0] aged_pool;
  logic [NUM_BANKS-1:0] limit_pool;

  assign aged_pool  = urgent_pool & aged;
  assign limit_pool = (aged_pool != '0) ? aged_pool : urgent_pool;

  always_comb begin
    urgent_pick = first_bank(limit_pool & closed_free);
    if (!urgent_pick[BANK_W]) begin
      urgent_pick = first_bank(limit_pool & open_free);
    end
    if (!urgent_pick[BANK_W]) begin
      urgent_pick = first_bank(limit_pool & ~in_refresh);
    end
  end

  // request decision
  req_state_e req_state_q;
  logic [1:0] gap_q;
  logic req_q;
  logic urgent_q;
  logic pull_q;
  phy_cmd_t cmd_q;
  logic hold_valid_q;
  logic [BANK_W-1:0] hold_bank_q;
  logic all_block_q;

  seq_instr_t cal_instr;
  logic allowed;
  logic in_pd;
  logic defer_below_limit;
  logic urgent_all;
  logic urgent_bank;
  logic want_pb;
  logic want_ab;
  logic [BANK_W-1:0] urgent_target;
  logic urgent_target_ok;

  logic refresh_due;
  logic pull_in_ok;
  logic mr_ahead;
  phy_cmd_t mr_cmd;

  logic new_req;
  logic new_urgent;
  logic new_pull;
  phy_cmd_t new_cmd;
  logic new_hold;
  logic new_all_block;

  assign cal_instr = seq_instr_t'(seq_table_i[refresh_cfg_i.cal_seq_entry]);
  assign allowed = !seq_busy_i && (power_i != PWR_SR);
  assign in_pd = (power_i == PWR_PD);
  assign defer_below_limit = in_pd || pd_wait_i;
  assign refresh_due = per_bank ? (debt > 0) : (debt >= REFAB_CREDIT);
  assign pull_in_ok = chan_idle_i && !due_only_i;
  assign urgent_all = enable && (fallback || (!per_bank && urgent_debt) || repay_all);
  assign urgent_bank = enable && per_bank && ((forced != '0) || urgent_debt || hold_valid_q);
  assign want_pb = enable && per_bank && ((debt > 0) || (pull_in_ok && (debt > pullin_floor)));
  assign want_ab = enable && !per_bank
      && ((debt >= REFAB_CREDIT)
          || (pull_in_ok && ((debt - REFAB_CREDIT) >= pullin_floor)));
  assign mr_ahead = mr_first_q && mr_due;
  assign urgent_target = hold_valid_q ? hold_bank_q : urgent_pick[BANK_W-1:0];
  assign urgent_target_ok = hold_valid_q || urgent_pick[BANK_W];

  function automatic phy_cmd_t bank_cmd(cmd_e cmd, logic [BANK_W-1:0] bank);
    phy_cmd_t c;
    c = '0;
    c.valid = 1'b1;
    c.cmd = cmd;
    c.bg = bank[BANK_W-1:BA_W];
    c.ba = bank[BA_W-1:0];
    return c;
  endfunction

  always_comb begin
    mr_cmd = bank_cmd(temp_due_q ? CMD_MRR : CMD_MPC, '0);
    mr_cmd.mr_addr = temp_due_q ? refresh_cfg_i.temp_mr_addr : cal_instr.mr_addr;
    mr_cmd.mr_data = temp_due_q ? '0 : cal_instr.mr_data;
  end

  always_comb begin
    new_req = 1'b0;
    new_urgent = 1'b0;
    new_cmd = '0;
    new_hold = 1'b0;
    new_all_block = 1'b0;
    new_pull = 1'b0;
    if (mr_ahead) begin
      new_req = 1'b1;
      new_cmd = mr_cmd;
    end else if (urgent_all) begin
      new_urgent = 1'b1;
      new_all_block = 1'b1;
      if (bank_open_i != '0) begin
        new_req = 1'b1;
        new_cmd = bank_cmd(CMD_PREA, '0);
      end else if (refresh_ending) begin
        // asked for a few cycles early, the timing check of the grant keeps tRFCab exact
        new_req = 1'b1;
        new_cmd = bank_cmd(CMD_REFAB, '0);
      end
    end else if (urgent_bank) begin
      new_urgent = 1'b1;
      if (urgent_target_ok && !in_refresh[urgent_target]) begin
        new_req  = 1'b1;
        new_hold = 1'b1;
        new_cmd  = bank_cmd(bank_open_i[urgent_target] ? CMD_PRE : CMD_REFPB, urgent_target);
      end
    end else if (mr_due) begin
      new_req = 1'b1;
      new_cmd = mr_cmd;
    end else if (!defer_below_limit && want_pb) begin
      if (closed_pick[BANK_W]) begin
        new_req = 1'b1;
        new_cmd = bank_cmd(CMD_REFPB, closed_pick[BANK_W-1:0]);
      end else if (open_pick[BANK_W]) begin
        new_req = 1'b1;
        new_cmd = bank_cmd(CMD_PRE, open_pick[BANK_W-1:0]);
      end
    end else if (!defer_below_limit && want_ab) begin
      if ((bank_open_i == '0) && (in_refresh == '0)) begin
        new_req = 1'b1;
        new_cmd = bank_cmd(CMD_REFAB, '0);
      end else if ((bank_open_i != '0) && (chan_idle_i || due_only_i)) begin
        new_req = 1'b1;
        new_cmd = bank_cmd(CMD_PREA, '0);
      end
    end
    new_pull = !new_urgent && !refresh_due
        && (new_cmd.cmd inside {CMD_REFPB, CMD_PRE, CMD_PREA, CMD_REFAB});
  end

  // withdraw a request the engine no longer wants as it stands
  logic cmd_bank_open;
  logic cmd_bank_hit;
  logic withdraw;

  assign cmd_bank_open = bank_open_i[{cmd_q.bg, cmd_q.ba}];
  assign cmd_bank_hit  = pending_hits[{cmd_q.bg, cmd_q.ba}];

  logic cmd_is_refresh;
  logic cmd_is_mr;

  assign cmd_is_refresh = cmd_q.cmd inside {CMD_REFPB, CMD_PRE, CMD_PREA, CMD_REFAB};
  assign cmd_is_mr = cmd_q.cmd inside {CMD_MRR, CMD_MPC};

  always_comb begin
    withdraw = !allowed;
    // An activate issued in the cycle of the decision, before the block, can leave a bank open
    // under a REFAB. The request is dropped and a PREA follows, even for an urgent REFAB.
    withdraw |= (cmd_q.cmd == CMD_REFAB) && (bank_open_i != '0);
    // the all-bank fallback takes over from a per-bank refresh still waiting for its grant,
    // and per-bank refresh takes over from an all-bank one once that is no longer wanted
    withdraw |= urgent_all && (cmd_q.cmd inside {CMD_PRE, CMD_REFPB});
    withdraw |= per_bank && !urgent_all && (cmd_q.cmd inside {CMD_PREA, CMD_REFAB});
    if (!urgent_q) begin
      withdraw |= (urgent_all || urgent_bank) && !(cmd_is_mr && mr_first_q);
      // a pulled-in refresh gives way once traffic returns or at the switch join
      withdraw |= cmd_is_refresh && !refresh_due && (!chan_idle_i || due_only_i);
      // a refresh below the limit gives way to due maintenance, none of which runs at the join
      withdraw |= cmd_is_refresh && mr_due;
      // and a per-bank one gives way to all-bank refresh after a rise of the derating
      withdraw |= !per_bank && (cmd_q.cmd inside {CMD_PRE, CMD_REFPB});
      withdraw |= cmd_is_mr && due_only_i;
      unique case (cmd_q.cmd)
        CMD_REFPB: withdraw |= cmd_bank_open;
        CMD_PRE:   withdraw |= cmd_bank_hit;
        CMD_PREA:  withdraw |= !chan_idle_i && !due_only_i;
        CMD_REFAB: withdraw |= (bank_open_i != '0);
        default:   ;
      endcase
    end
  end

  assign temp_granted = req_q && maint_gnt_i && (cmd_q.cmd == CMD_MRR);
  assign refresh_granted = req_q && maint_gnt_i && (cmd_q.cmd inside {CMD_REFPB, CMD_REFAB});
  assign cal_granted  = req_q && maint_gnt_i && (cmd_q.cmd == CMD_MPC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_state_q <= REQ_IDLE;
      gap_q <= '0;
      req_q <= 1'b0;
      urgent_q <= 1'b0;
      pull_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      unique case (req_state_q)
        REQ_IDLE: begin
          if (allowed && new_req) begin
            req_state_q <= REQ_ON;
            req_q <= 1'b1;
            urgent_q <= new_urgent;
            pull_q <= new_pull;
            cmd_q <= new_cmd;
          end
        end
        REQ_ON: begin
          if (maint_gnt_i) begin
            req_state_q <= REQ_GAP;
            gap_q <= 2'(GAP_CYCLES - 1);
            req_q <= 1'b0;
            urgent_q <= 1'b0;
          end else if (withdraw) begin
            req_state_q <= REQ_IDLE;
            req_q <= 1'b0;
            urgent_q <= 1'b0;
          end
        end
        default: begin
          if (gap_q == '0) begin
            req_state_q <= REQ_IDLE;
          end else begin
            gap_q <= gap_q - 1'b1;
          end
        end
      endcase
    end
  end

  // bank blocking for urgent refresh
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      hold_bank_q  <= '0;
      all_block_q  <= 1'b0;
    end else begin
      if (refab_seen || !enable || (hold_valid_q && refpb_seen[hold_bank_q])) begin
        hold_valid_q <= 1'b0;
      end else if ((req_state_q == REQ_IDLE) && allowed && new_req && new_hold) begin
        hold_valid_q <= 1'b1;
        hold_bank_q  <= {new_cmd.bg, new_cmd.ba};
      end
      // the block ends with the REFAB, or once no all-bank refresh is wanted, as when the
      // derating falls back into per-bank refresh after the PREA
      if (refab_seen || !urgent_all) begin
        all_block_q <= 1'b0;
      end else if ((req_state_q == REQ_IDLE) && allowed && new_req && new_all_block) begin
        all_block_q <= 1'b1;
      end
    end
  end

  // REFPB spacing
  logic [7:0] pbr_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pbr_left_q <= '0;
    end else if (refpb_count != '0) begin
      pbr_left_q <= (tset_i.t_pbr2pbr == '0) ? '0 : tset_i.t_pbr2pbr - 1'b1;
    end else if (pbr_left_q != '0) begin
      pbr_left_q <= pbr_left_q - 1'b1;
    end
  end

  // An ACT counts toward tRRD and tFAW of the next REFPB, so one issued just before an urgent
  // REFPB falls due would push it past its step. Every ACT is therefore held back from
  // tFAW + 2 cycles before the REFPB spacing ends, allowing for the two-cycle lookahead of
  // the ready vectors, until the REFPB issues. A bank still to be closed has its own margin.
  assign act_block_o = hold_valid_q && !bank_open_i[hold_bank_q]
      && ({1'b0, pbr_left_q} <= ({1'b0, tset_i.t_faw} + 9'd2));

  // A temperature read or calibration that has waited a few cycles blocks every bank, so the
  // data bus drains for it under traffic. The delay lets an idle read's fast activate go first.
  logic [MR_WAIT_W-1:0] mr_wait_q;
  logic mr_block;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mr_wait_q <= '0;
    end else if (!req_q || !cmd_is_mr) begin
      mr_wait_q <= '0;
    end else if (mr_wait_q != MR_BLOCK_AFTER) begin
      mr_wait_q <= mr_wait_q + 1'b1;
    end
  end

  assign mr_block = req_q && (mr_wait_q == MR_BLOCK_AFTER);

  always_comb begin
    bank_block_o = '0;
    if (hold_valid_q) begin
      bank_block_o[hold_bank_q] = 1'b1;
    end
    if (all_block_q || fallback || repay_all || mr_block) begin
      bank_block_o = '1;
    end
  end

  // hold for an idle read on its way in
  logic read_hold;
  logic [READ_HOLD_W-1:0] read_hold_count_q;

  // A refresh below the postpone limit is kept off the slots while a read to an idle channel
  // is between its AR handshake and the arbiter, so that the read's fast-path activate is not
  // pushed back by tPBR2ACT. The hold is bounded, because a piece can wait at the arbiter.
  assign read_hold = req_q && !urgent_q && (cmd_q.cmd != CMD_PRE) && read_near_i && chan_idle_i
      && (read_hold_count_q != READ_HOLD_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_hold_count_q <= '0;
    end else if (read_hold) begin
      read_hold_count_q <= read_hold_count_q + 1'b1;
    end else if (!read_near_i) begin
      read_hold_count_q <= '0;
    end
  end

  // a pulled-in refresh or maintenance asked for before the switch join is not issued there
  assign maint_req_o = req_q && !read_hold && !(due_only_i && (pull_q || cmd_is_mr));
  assign maint_cmd_o = cmd_q;
  assign maint_urgent_o = req_q && urgent_q;

  logic unused_inputs;
  assign unused_inputs = ^{tset_i, cal_instr, seq_table_i, temp_field[MR_DATA_W-1:3], refresh_cfg_i.paydown_threshold};

  // debt at the limit is served
  `YDM_ASSERT(
      debt_served_at_limit_a,
      (enable && (debt > postpone_limit) && (req_state_q == REQ_IDLE) && allowed && (in_refresh == '0) && !mr_ahead) |=> (maint_req_o && maint_urgent_o))

  // no request for a bank in refresh
  `YDM_ASSERT(no_req_bank_in_refresh_a,
              (maint_req_o && (maint_cmd_o.cmd inside {CMD_REFPB, CMD_PRE})) |-> !in_refresh[{
              maint_cmd_o.bg, maint_cmd_o.ba}])
  `YDM_ASSERT(no_refab_in_refresh_a,
              (maint_req_o && (maint_cmd_o.cmd == CMD_REFAB)) |-> refresh_ending)

  // Urgency only from the lead below the limit. Checked where a request starts, because the
  // threshold can rise under a pending request when the set or the derating table changes.
  `YDM_ASSERT(urgent_at_limit_a,
              $rose(maint_urgent_o) |-> $past(
                  urgent_debt || (forced != '0) || fallback || hold_valid_q || repay_all))
  `YDM_ASSERT(urgent_bank_blocked_a,
              (maint_urgent_o && (maint_cmd_o.cmd inside {CMD_REFPB, CMD_PRE})) |-> bank_block_o[{
              maint_cmd_o.bg, maint_cmd_o.ba}])

  // handshake
  `YDM_ASSERT(gnt_with_req_a, maint_gnt_i |-> maint_req_o)
  `YDM_ASSERT(req_stable_a, (req_q && !maint_gnt_i && !withdraw) |=> (req_q && $stable(cmd_q)))

  // only a refresh below the limit is held, and never for long
  `YDM_ASSERT(urgent_never_held_a, (req_q && urgent_q) |-> maint_req_o)
  `YDM_ASSERT(read_hold_bounded_a, read_hold_count_q <= READ_HOLD_MAX)
  `YDM_ASSERT(quiet_when_not_allowed_a, !allowed |=> !maint_req_o)

  // only refreshes that fall due at the switch join
  `YDM_ASSERT(join_due_only_a, (maint_req_o && due_only_i) |-> (!pull_q && !cmd_is_mr))
  `YDM_ASSERT(mr_block_only_mr_a, mr_block |-> (req_q && cmd_is_mr))
  `YDM_ASSERT_KNOWN(req_known_a, maint_req_o)

endmodule
