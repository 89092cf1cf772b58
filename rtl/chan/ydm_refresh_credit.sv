`include "ydm_assert.svh"

module ydm_refresh_credit
  import ydm_pkg::*;
#(
    parameter int unsigned DEBT_W = 10
) (
    input logic clk_i,
    input logic rst_ni,
    input refresh_cfg_t refresh_cfg_i,
    input timing_set_t tset_i,
    input logic init_done_i,
    input power_e power_i,
    input logic [2:0] derate_shift_i,
    input logic [NUM_BANKS-1:0] refpb_seen_i,
    input logic [1:0] refpb_count_i,
    input logic [1:0] refab_count_i,
    output logic signed [DEBT_W-1:0] debt_o,
    output logic urgent_o,
    output logic limit_low_o,
    output logic limit_o,
    output logic per_bank_o,
    output logic repay_all_o,
    output logic fallback_o,
    output logic [NUM_BANKS-1:0] forced_o,
    output logic [NUM_BANKS-1:0] aged_o,
    output logic [NUM_BANKS-1:0] round_done_o,
    output logic [NUM_BANKS-1:0] in_refresh_o,
    output logic refresh_ending_o
);

  localparam int unsigned AGE_W = 7;
  localparam int unsigned REFI_W = 12;
  localparam int unsigned RFC_W = 8;
  localparam int unsigned FALLBACK_W = 16;
  localparam int unsigned WAIT_W = 12;
  localparam int unsigned LEAD_W = 6;
  localparam int unsigned LEAD_STEPS = 6;
  localparam logic [LEAD_W-1:0] LEAD_MAX = '1;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = DEBT_W'(255);
  localparam logic signed [DEBT_W-1:0] DEBT_ONE = DEBT_W'(1);
  // PULLIN_LIMIT is at most 15, so a REFAB may always pay down to minus 15
  localparam logic signed [DEBT_W-1:0] REFAB_FLOOR = -DEBT_W'(15);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] ROUND_TICKS = AGE_W'(NUM_BANKS);
  // an all-bank refresh may be requested this many cycles before the one in progress ends
  localparam logic [RFC_W-1:0] REFAB_LEAD = RFC_W'(3);

  // settings
  logic enable;
  logic per_bank;
  logic per_bank_keeps_up_q;
  logic refab_repays_faster_q;
  logic signed [DEBT_W-1:0] postpone_limit;
  logic signed [DEBT_W-1:0] pullin_floor;
  logic [AGE_W-1:0] deadline;

  assign enable = refresh_cfg_i.enable;
  assign per_bank = refresh_cfg_i.per_bank && per_bank_keeps_up_q;
  assign postpone_limit = DEBT_W'(refresh_cfg_i.postpone_limit);
  assign pullin_floor = -DEBT_W'(refresh_cfg_i.pullin_limit);
  assign deadline = AGE_W'(refresh_cfg_i.postpone_limit) + ROUND_TICKS;

  logic refab_seen;
  assign refab_seen = (refab_count_i != '0);

  // power transitions
  power_e power_prev_q;
  logic   sr_exit;
  logic   accrue;

  assign sr_exit = (power_prev_q == PWR_SR) && (power_i != PWR_SR);

  // The device owes no refresh before initialization, so no credit accrues until it completes,
  // even when refresh was enabled first.
  assign accrue  = enable && init_done_i && (power_i != PWR_SR);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_prev_q <= PWR_ACTIVE;
    end else begin
      power_prev_q <= power_i;
    end
  end

  // derated refresh interval
  logic [REFI_W-1:0] refi_pb;
  logic [REFI_W-1:0] period_last_q;
  logic [REFI_W-1:0] interval_q;
  logic tick;

  assign refi_pb = tset_i.t_refi[15:4] >> derate_shift_i;
  assign tick = accrue && (interval_q >= period_last_q);

  // Per-bank refresh keeps up only while 8 tPBR2PBR <= 7 tREFIpb, and after a hold the excess
  // is repaid by all-bank refresh when that pays faster, 16 credits per tRFCab, unless the
  // all-bank fallback is disabled.
  logic [REFI_W-1:0] refi_q;
  logic [REFI_W+2:0] refpb_span;
  logic [REFI_W+2:0] refi_share;

  assign refpb_span = (REFI_W + 3)'(tset_i.t_pbr2pbr) << 3;
  assign refi_share = ((REFI_W + 3)'(refi_q) << 3) - (REFI_W + 3)'(refi_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refi_q <= '1;
      per_bank_keeps_up_q <= 1'b1;
      refab_repays_faster_q <= 1'b1;
    end else begin
      refi_q <= refi_pb;
      per_bank_keeps_up_q <= (refpb_span <= refi_share);
      refab_repays_faster_q <= ((RFC_W + 4)'(tset_i.t_rfcab) < ((RFC_W + 4)'(tset_i.t_pbr2pbr) << 4))
          && (refresh_cfg_i.fallback_cycles != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // all ones until the interval is first loaded, so no credit issues out of reset
      period_last_q <= '1;
      interval_q <= '0;
    end else begin
      period_last_q <= (refi_pb == '0) ? '0 : refi_pb - 1'b1;
      if (!accrue) begin
        interval_q <= interval_q;
      end else if (tick) begin
        interval_q <= '0;
      end else begin
        interval_q <= interval_q + 1'b1;
      end
    end
  end

  // debt
  logic signed [DEBT_W-1:0] debt_q;
  logic signed [DEBT_W-1:0] debt_d;
  logic signed [DEBT_W-1:0] debt_accrued;
  logic signed [DEBT_W-1:0] debt_sum;
  logic signed [DEBT_W-1:0] payment;
  logic signed [DEBT_W-1:0] payment_floor;

  assign payment = DEBT_W'(refpb_count_i) + (DEBT_W'(refab_count_i) <<< 4);
  assign payment_floor = refab_seen ? REFAB_FLOOR : pullin_floor;
  assign debt_accrued = debt_q + DEBT_W'(tick);
  assign debt_sum = debt_accrued - payment;

  // A payment is cut at its floor and never raises the debt. Credits accrue from below the
  // pull-in floor after a REFAB without being clamped.
  always_comb begin
    debt_d = debt_sum;
    if ((payment != '0) && (debt_d < payment_floor)) begin
      debt_d = (debt_accrued < payment_floor) ? debt_accrued : payment_floor;
    end
    if (debt_d > DEBT_MAX) begin
      debt_d = DEBT_MAX;
    end
    // pulled-in credit is not carried across self-refresh
    if (sr_exit && (debt_d < 0)) begin
      debt_d = '0;
    end
    // the REFAB of the initialization sequence is not counted as pulled-in credit
    if (!enable || !init_done_i) begin
      debt_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      debt_q <= '0;
    end else begin
      debt_q <= debt_d;
    end
  end

  assign debt_o = debt_q;
  logic at_limit;

  assign at_limit = enable && (debt_q >= postpone_limit);

  // Longest wait of an urgent refresh (D_ref) in the active set. It counts a REFAB in
  // progress, which a repayment or the all-bank mode can leave running at the threshold.
  logic [WAIT_W-1:0] close_wait_q;
  logic [WAIT_W-1:0] precharge_wait_q;
  logic [WAIT_W-1:0] maint_wait_q;
  logic [WAIT_W-1:0] refresh_wait_q;
  logic [WAIT_W-1:0] piece_cycles;
  logic [WAIT_W-1:0] write_close;
  logic [WAIT_W-1:0] close_wait;
  logic [WAIT_W-1:0] refpb_wait;
  logic [WAIT_W-1:0] refab_wait;
  logic [WAIT_W-1:0] precharge_wait;

  assign piece_cycles = WAIT_W'(burst_cycles(tset_i.ratio));
  assign write_close  = WAIT_W'(tset_i.wl) + piece_cycles + WAIT_W'(tset_i.t_wr);
  assign refpb_wait   = WAIT_W'(tset_i.t_rp) + WAIT_W'(tset_i.t_pbr2pbr);
  assign refab_wait   = WAIT_W'(tset_i.t_rpab) + WAIT_W'(tset_i.t_rfcab);

  always_comb begin
    close_wait = WAIT_W'(tset_i.t_ras);
    if (WAIT_W'(tset_i.t_rtp) > close_wait) begin
      close_wait = WAIT_W'(tset_i.t_rtp);
    end
    if (write_close > close_wait) begin
      close_wait = write_close;
    end
    precharge_wait = refpb_wait;
    if (refab_wait > precharge_wait) begin
      precharge_wait = refab_wait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_wait_q <= '0;
      precharge_wait_q <= '0;
      maint_wait_q <= '0;
      refresh_wait_q <= '0;
    end else begin
      close_wait_q <= close_wait;
      precharge_wait_q <= precharge_wait;
      maint_wait_q <= WAIT_W'(tset_i.wl) + piece_cycles + WAIT_W'(tset_i.t_wtr_l)
          + WAIT_W'(tset_i.t_mrd) + WAIT_W'(tset_i.t_rtw) + WAIT_W'(24);
      refresh_wait_q <= close_wait_q + precharge_wait_q + (maint_wait_q << 1) + WAIT_W'(8);
    end
  end

  // Credit interval at the highest derating that can come into force: the largest table
  // entry, or the shift in force if the table was rewritten below it.
  logic [2:0] hot_shift;
  logic [REFI_W-1:0] hot_refi_q;

  always_comb begin
    hot_shift = derate_shift_i;
    for (int i = 0; i < 8; i++) begin
      if (refresh_cfg_i.temp_enable && (refresh_cfg_i.derate[i] > hot_shift)) begin
        hot_shift = refresh_cfg_i.derate[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hot_refi_q <= '0;
    end else begin
      hot_refi_q <= tset_i.t_refi[15:4] >> hot_shift;
    end
  end

  // Urgent lead ceil(D_ref / R_hot) in credits, from a restoring division of D_ref - 1 that
  // takes one quotient bit a cycle and starts again at once, so the lead follows a change of
  // the set or the table within 20 cycles. A lead of LEAD_MAX makes every due refresh urgent.
  logic [2:0] lead_step_q;
  logic [WAIT_W-1:0] lead_rem_q;
  logic [WAIT_W+LEAD_W-1:0] lead_part_q;
  logic [LEAD_W-2:0] lead_quo_q;
  logic lead_sat_q;
  logic [LEAD_W-1:0] lead_q;
  logic lead_fits;
  logic [LEAD_W-1:0] lead_quo_d;
  logic [WAIT_W-1:0] lead_num;

  assign lead_num   = (refresh_wait_q == '0) ? '0 : refresh_wait_q - 1'b1;
  assign lead_fits  = ((WAIT_W + LEAD_W)'(lead_rem_q) >= lead_part_q);
  assign lead_quo_d = {lead_quo_q, lead_fits};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_step_q <= '0;
      lead_rem_q <= '0;
      lead_part_q <= '0;
      lead_quo_q <= '0;
      lead_sat_q <= 1'b1;
      lead_q <= LEAD_MAX;
    end else if (lead_step_q == '0) begin
      lead_step_q <= 3'd1;
      lead_rem_q <= lead_num;
      lead_part_q <= (WAIT_W + LEAD_W)'(hot_refi_q) << (LEAD_W - 1);
      lead_quo_q <= '0;
      lead_sat_q <= ((WAIT_W + LEAD_W + 1)'(lead_num)
          >= ((WAIT_W + LEAD_W + 1)'(hot_refi_q) << LEAD_W));
    end else begin
      if (lead_fits) begin
        lead_rem_q <= lead_rem_q - WAIT_W'(lead_part_q);
      end
      lead_part_q <= lead_part_q >> 1;
      lead_quo_q  <= lead_quo_d[LEAD_W-2:0];
      if (lead_step_q == 3'(LEAD_STEPS)) begin
        lead_step_q <= '0;
        lead_q <= (lead_sat_q || (lead_quo_d == LEAD_MAX)) ? LEAD_MAX : lead_quo_d + 1'b1;
      end else begin
        lead_step_q <= lead_step_q + 1'b1;
      end
    end
  end

  // a refresh is urgent from the lead below the postpone limit, and never at zero debt
  logic signed [DEBT_W-1:0] urgent_from_q;
  logic signed [DEBT_W-1:0] urgent_from_d;

  assign urgent_from_d = postpone_limit - $signed(DEBT_W'(lead_q));

  // the limit is too low when the lead reaches it
  logic limit_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_from_q <= DEBT_ONE;
      limit_low_q   <= 1'b1;
    end else begin
      urgent_from_q <= (urgent_from_d < DEBT_ONE) ? DEBT_ONE : urgent_from_d;
      limit_low_q   <= (urgent_from_d < DEBT_ONE);
    end
  end

  assign urgent_o = enable && (debt_q >= urgent_from_q);
  assign limit_low_o = limit_low_q;
  logic over_limit;

  assign over_limit = enable && (debt_q > postpone_limit);

  // every bank stays blocked while an excess is repaid by all-bank refresh
  logic repay_all_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repay_all_q <= 1'b0;
    end else begin
      repay_all_q <= over_limit && refab_repays_faster_q;
    end
  end

  assign repay_all_o = repay_all_q;

  // The limit seen by the sequencer and the update arbiter is registered from the next debt,
  // so it matches the debt register in every cycle without a compare on their paths.
  logic limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= 1'b0;
    end else begin
      limit_q <= enable && (debt_d >= postpone_limit) && (debt_d > 0);
    end
  end

  assign limit_o = limit_q;
  assign per_bank_o = per_bank;

  // fallback to all-bank refresh
  logic [FALLBACK_W-1:0] limit_cycles_q;
  logic fallback_q;
  logic fallback_due;

  assign fallback_due = (refresh_cfg_i.fallback_cycles != '0)
      && (limit_cycles_q >= refresh_cfg_i.fallback_cycles);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_cycles_q <= '0;
      fallback_q <= 1'b0;
    end else begin
      if (!at_limit || refab_seen) begin
        limit_cycles_q <= '0;
      end else if (limit_cycles_q != '1) begin
        limit_cycles_q <= limit_cycles_q + 1'b1;
      end
      if (!enable || refab_seen) begin
        fallback_q <= 1'b0;
      end else if (fallback_due || sr_exit) begin
        fallback_q <= 1'b1;
      end
    end
  end

  assign fallback_o = fallback_q;

  // per-bank age, round and refresh busy
  logic [NUM_BANKS-1:0][AGE_W-1:0] age_q;
  logic [NUM_BANKS-1:0][RFC_W-1:0] rfc_q;
  logic [NUM_BANKS-1:0] round_q;
  logic [NUM_BANKS-1:0] round_d;

  // A REFAB refreshes every bank once and leaves the round as it was, so the banks still owed
  // a REFPB in this round keep their turn.
  always_comb begin
    round_d = round_q | refpb_seen_i;
    if (round_d == '1) begin
      round_d = '0;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign forced_o[b] = enable && per_bank && (age_q[b] >= deadline);
    assign aged_o[b] = (age_q[b] >= ROUND_TICKS);
    assign in_refresh_o[b] = (rfc_q[b] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q[b] <= '0;
        rfc_q[b] <= '0;
      end else begin
        if (refab_seen || refpb_seen_i[b] || !enable) begin
          age_q[b] <= '0;
        end else if (tick && (age_q[b] != AGE_MAX)) begin
          age_q[b] <= age_q[b] + 1'b1;
        end
        if (refab_seen) begin
          rfc_q[b] <= tset_i.t_rfcab;
        end else if (refpb_seen_i[b]) begin
          rfc_q[b] <= tset_i.t_rfcpb;
        end else if (in_refresh_o[b]) begin
          rfc_q[b] <= rfc_q[b] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q <= '0;
    end else begin
      round_q <= round_d;
    end
  end

  assign round_done_o = round_q;

  always_comb begin
    refresh_ending_o = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      refresh_ending_o &= (rfc_q[b] <= REFAB_LEAD);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{tset_i, refresh_cfg_i};

  // debt stays within its limits
  `YDM_ASSERT(debt_above_floor_a, debt_q >= REFAB_FLOOR)
  `YDM_ASSERT(below_pullin_after_refab_a,
              ((debt_d < pullin_floor) && (debt_d < debt_q)) |-> refab_seen)
  `YDM_ASSERT(debt_below_max_a, debt_q <= DEBT_MAX)
  `YDM_ASSERT(limit_matches_debt_a,
              $stable(refresh_cfg_i) |-> (limit_q == (at_limit && (debt_q > 0))))
  `YDM_ASSERT(repay_only_over_limit_a, repay_all_q |-> $past(over_limit))
  `YDM_ASSERT(urgent_by_limit_a, ($stable(refresh_cfg_i.postpone_limit)
                                 && at_limit && (debt_q > 0)) |-> urgent_o)
  `YDM_ASSERT(urgent_from_positive_a, urgent_from_q > 0)
  `YDM_ASSERT(limit_low_at_lowest_threshold_a, limit_low_q |-> (urgent_from_q == DEBT_ONE))
  `YDM_ASSERT(debt_zero_disabled_a, (!enable || !init_done_i) |=> (debt_q == '0))

endmodule
