`include "ydm_assert.svh"

module ydm_timing
  import ydm_pkg::*;
  import ydm_timing_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input timing_set_t [NUM_POINTS-1:0] tset_prog_i,
    input logic tset_load_i,
    input logic [POINT_W-1:0] tset_point_i,
    output timing_set_t tset_o,
    input slot_cmd_t [1:0] slot_i,
    input power_e power_i,
    input logic seq_busy_i,
    input logic upd_hold_i,
    input logic init_i,
    input logic rd_expect_i,
    output logic [NUM_BANKS-1:0] act_rdy_o,
    output logic [NUM_BANKS-1:0] rd_rdy_o,
    output logic [NUM_BANKS-1:0] wr_rdy_o,
    output logic [NUM_BANKS-1:0] pre_rdy_o,
    output logic [NUM_BANKS-1:0] refpb_rdy_o,
    output logic prea_rdy_o,
    output logic refab_rdy_o,
    output logic mr_rdy_o,
    output logic power_rdy_o,
    output logic [NUM_BANKS-1:0] bank_open_o,
    output logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row_o,
    output logic data_idle_o,
    output logic idle_o
);

  localparam int unsigned FAW_DEPTH = 4;

  // active timing set
  // The load only enables the flops, so the spacing adders start at the programmed set and
  // the load condition, which waits for data in flight, stays off their path.
  timing_set_t  tset_next;
  timing_set_t  tset_q;
  spacing_set_t spacing_q;

  assign tset_next = tset_prog_i[tset_point_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tset_q    <= '0;
      spacing_q <= '0;
    end else if (tset_load_i) begin
      tset_q    <= tset_next;
      spacing_q <= derive_spacing(tset_next);
    end
  end

  assign tset_o = tset_q;

  // slot decode
  logic [NUM_BANKS-1:0] act_bank;
  logic [NUM_BANKS-1:0] rd_bank;
  logic [NUM_BANKS-1:0] wr_bank;
  logic [NUM_BANKS-1:0] pre_bank;
  logic [NUM_BANKS-1:0] refpb_bank;
  logic [NUM_BANKS-1:0][ROW_W-1:0] act_row;
  logic [NUM_BG-1:0] cas_group;
  logic [NUM_BG-1:0] wr_group;
  logic any_rd, any_wr, any_mrr, any_mrw, any_act, any_pre, any_refpb;
  logic prea, refab, pde, pdx, sre, srx;

  always_comb begin
    act_bank   = '0;
    rd_bank    = '0;
    wr_bank    = '0;
    pre_bank   = '0;
    refpb_bank = '0;
    act_row    = '0;
    cas_group  = '0;
    wr_group   = '0;
    any_rd     = 1'b0;
    any_wr     = 1'b0;
    any_mrr    = 1'b0;
    any_mrw    = 1'b0;
    prea       = 1'b0;
    refab      = 1'b0;
    pde        = 1'b0;
    pdx        = 1'b0;
    sre        = 1'b0;
    srx        = 1'b0;
    for (int s = 0; s < 2; s++) begin
      logic [BANK_W-1:0] bank;
      bank = {slot_i[s].cmd.bg, slot_i[s].cmd.ba};
      if (slot_i[s].cmd.valid) begin
        unique case (slot_i[s].cmd.cmd)
          CMD_ACT: begin
            act_bank[bank] = 1'b1;
            act_row[bank]  = slot_i[s].cmd.row;
          end
          CMD_RD: begin
            rd_bank[bank] = 1'b1;
            cas_group[slot_i[s].cmd.bg] = 1'b1;
            any_rd = 1'b1;
          end
          CMD_WR: begin
            wr_bank[bank] = 1'b1;
            cas_group[slot_i[s].cmd.bg] = 1'b1;
            wr_group[slot_i[s].cmd.bg] = 1'b1;
            any_wr = 1'b1;
          end
          CMD_PRE: pre_bank[bank] = 1'b1;
          CMD_PREA: prea = 1'b1;
          CMD_REFPB: refpb_bank[bank] = 1'b1;
          CMD_REFAB: refab = 1'b1;
          CMD_MRW, CMD_MPC: any_mrw = 1'b1;
          CMD_MRR: any_mrr = 1'b1;
          CMD_PDE: pde = 1'b1;
          CMD_PDX: pdx = 1'b1;
          CMD_SRE: sre = 1'b1;
          CMD_SRX: srx = 1'b1;
          default: ;
        endcase
      end
    end
    any_act   = (|act_bank) || (|refpb_bank);
    any_pre   = (|pre_bank) || prea;
    any_refpb = |refpb_bank;
  end

  // banks
  logic [NUM_BANKS-1:0] bank_act_ok;
  logic [NUM_BANKS-1:0] bank_cas_ok;
  logic [NUM_BANKS-1:0] bank_pre_ok;
  logic [NUM_BANKS-1:0] bank_refresh_ok;
  logic [NUM_BANKS-1:0] bank_refresh_done;
  logic [NUM_BANKS-1:0] bank_open_now;
  logic [NUM_BANKS-1:0] bank_act_legal;
  logic [NUM_BANKS-1:0] bank_cas_legal;
  logic [NUM_BANKS-1:0] bank_pre_legal;
  logic [NUM_BANKS-1:0] bank_refresh_legal;
  logic [NUM_BANKS-1:0] bank_refresh_idle;
  logic [NUM_BANKS-1:0] bank_precharge_idle;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    ydm_timing_bank u_bank (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .spacing_i       (spacing_q),
        .act_i           (act_bank[b]),
        .act_row_i       (act_row[b]),
        .rd_i            (rd_bank[b]),
        .wr_i            (wr_bank[b]),
        .pre_i           (pre_bank[b]),
        .prea_i          (prea),
        .refpb_i         (refpb_bank[b]),
        .refab_i         (refab),
        .init_i          (init_i),
        .open_o          (bank_open_o[b]),
        .row_o           (bank_row_o[b]),
        .act_ok_o        (bank_act_ok[b]),
        .cas_ok_o        (bank_cas_ok[b]),
        .pre_ok_o        (bank_pre_ok[b]),
        .refresh_ok_o    (bank_refresh_ok[b]),
        .refresh_done_o  (bank_refresh_done[b]),
        .open_now_o      (bank_open_now[b]),
        .act_legal_o     (bank_act_legal[b]),
        .cas_legal_o     (bank_cas_legal[b]),
        .pre_legal_o     (bank_pre_legal[b]),
        .refresh_legal_o (bank_refresh_legal[b]),
        .refresh_idle_o  (bank_refresh_idle[b]),
        .precharge_idle_o(bank_precharge_idle[b])
    );
  end

  // bank groups
  logic [NUM_BG-1:0] ccd_l_ok, ccd_l_zero;
  logic [NUM_BG-1:0] wtr_l_ok, wtr_l_zero;

  // an MRR names no bank group, so it spaces the column commands of every group
  for (genvar g = 0; g < NUM_BG; g++) begin : g_group
    ydm_timing_cnt #(
        .WIDTH(SPACE_W)
    ) u_ccd_l (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .load_i (cas_group[g] || any_mrr),
        .value_i(spacing_q.ccd_l.value),
        .blocks_i (spacing_q.ccd_l.blocks),
        .ok_o   (ccd_l_ok[g]),
        .zero_o (ccd_l_zero[g])
    );

    ydm_timing_cnt #(
        .WIDTH(SPACE_W)
    ) u_wtr_l (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .load_i (wr_group[g]),
        .value_i(spacing_q.wtr_l.value),
        .blocks_i (spacing_q.wtr_l.blocks),
        .ok_o   (wtr_l_ok[g]),
        .zero_o (wtr_l_zero[g])
    );
  end

  // channel spacings
  logic ccd_s_ok, wtr_s_ok, rtw_ok, rrd_ok, ppd_ok, pbr2act_ok, pbr2pbr_ok;
  logic mr_ok, mrd_ok, mrr_ok, rfcab_ok, power_ok, data_ok;
  logic ccd_s_zero, wtr_s_zero, rtw_zero, rrd_zero, ppd_zero, pbr2act_zero, pbr2pbr_zero;
  logic mr_zero, mrd_zero, mrr_zero, rfcab_zero, power_zero, data_zero;
  spacing_t power_space;
  spacing_t data_space;

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_ccd_s (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_rd || any_wr || any_mrr),
      .value_i(spacing_q.ccd_s.value),
      .blocks_i (spacing_q.ccd_s.blocks),
      .ok_o   (ccd_s_ok),
      .zero_o (ccd_s_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_wtr_s (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_wr),
      .value_i(spacing_q.wtr_s.value),
      .blocks_i (spacing_q.wtr_s.blocks),
      .ok_o   (wtr_s_ok),
      .zero_o (wtr_s_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_rtw (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_rd || any_mrr),
      .value_i(spacing_q.rtw.value),
      .blocks_i (spacing_q.rtw.blocks),
      .ok_o   (rtw_ok),
      .zero_o (rtw_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_rrd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_act),
      .value_i(spacing_q.rrd.value),
      .blocks_i (spacing_q.rrd.blocks),
      .ok_o   (rrd_ok),
      .zero_o (rrd_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_ppd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_pre),
      .value_i(spacing_q.ppd.value),
      .blocks_i (spacing_q.ppd.blocks),
      .ok_o   (ppd_ok),
      .zero_o (ppd_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_pbr2act (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_refpb),
      .value_i(spacing_q.pbr2act.value),
      .blocks_i (spacing_q.pbr2act.blocks),
      .ok_o   (pbr2act_ok),
      .zero_o (pbr2act_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_pbr2pbr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_refpb),
      .value_i(spacing_q.pbr2pbr.value),
      .blocks_i (spacing_q.pbr2pbr.blocks),
      .ok_o   (pbr2pbr_ok),
      .zero_o (pbr2pbr_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_mr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_mrw),
      .value_i(spacing_q.mrw.value),
      .blocks_i (spacing_q.mrw.blocks),
      .ok_o   (mr_ok),
      .zero_o (mr_zero)
  );

  // mode-register read and all-bank refresh to any command
  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_mrr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_mrr),
      .value_i(spacing_q.mrr.value),
      .blocks_i (spacing_q.mrr.blocks),
      .ok_o   (mrr_ok),
      .zero_o (mrr_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_rfcab (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (refab),
      .value_i(spacing_q.rfcab.value),
      .blocks_i (spacing_q.rfcab.blocks),
      .ok_o   (rfcab_ok),
      .zero_o (rfcab_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_mrd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_mrw),
      .value_i(spacing_q.mrd.value),
      .blocks_i (spacing_q.mrd.blocks),
      .ok_o   (mrd_ok),
      .zero_o (mrd_zero)
  );

  // power-state spacing, entry to exit and exit to the next command
  always_comb begin
    power_space = spacing_q.xp;
    if (pde) power_space = spacing_q.cke;
    else if (sre) power_space = spacing_q.sr;
    else if (srx) power_space = spacing_q.xsr;
  end

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_power (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (pde || pdx || sre || srx),
      .value_i(power_space.value),
      .blocks_i (power_space.blocks),
      .ok_o   (power_ok),
      .zero_o (power_zero)
  );

  // data bus in flight
  assign data_space = any_wr ? spacing_q.wr_data : spacing_q.rd_data;

  ydm_timing_cnt #(
      .WIDTH   (SPACE_W),
      .KEEP_MAX(1'b1)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (any_rd || any_wr || any_mrr),
      .value_i(data_space.value),
      .blocks_i (data_space.blocks),
      .ok_o   (data_ok),
      .zero_o (data_zero)
  );

  // four-activate window, one countdown per recent activate
  logic [FAW_DEPTH-1:0][SPACE_W-1:0] faw_count_d, faw_count_q;
  logic [FAW_DEPTH-1:0] faw_near_d, faw_near_q;
  logic faw_ok, faw_zero;

  always_comb begin
    for (int k = 0; k < FAW_DEPTH; k++) begin
      logic [SPACE_W-1:0] source;
      source = faw_count_q[k];
      if (any_act) source = (k == 0) ? '0 : faw_count_q[k-1];
      faw_count_d[k] = (source != '0) ? source - 1'b1 : '0;
      if (any_act && (k == 0)) faw_count_d[k] = spacing_q.faw.value;
      faw_near_d[k] = faw_count_d[k] <= SPACE_W'(2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      faw_count_q <= '0;
      faw_near_q  <= '1;
    end else begin
      faw_count_q <= faw_count_d;
      faw_near_q  <= faw_near_d;
    end
  end

  assign faw_ok   = any_act ? faw_near_q[FAW_DEPTH-2] : faw_near_q[FAW_DEPTH-1];
  assign faw_zero = faw_count_q[FAW_DEPTH-1] == '0;

  // power state as seen by the device
  logic powered_down_q;
  logic powered_down;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      powered_down_q <= 1'b0;
    end else if (pde || sre) begin
      powered_down_q <= 1'b1;
    end else if (pdx || srx) begin
      powered_down_q <= 1'b0;
    end
  end

  assign powered_down = (powered_down_q || pde || sre) && !(pdx || srx);

  // ready two cycles ahead
  logic awake_ok;
  logic act_allowed;
  logic cas_data_idle;
  logic all_refresh_done;
  logic mrr_cas_ok;

  assign awake_ok = power_ok && !powered_down && mrd_ok && mrr_ok && rfcab_ok;
  assign act_allowed = awake_ok && (power_i == PWR_ACTIVE) && !seq_busy_i && !upd_hold_i;
  assign all_refresh_done = &bank_refresh_done;
  // The data counter ends RL + n cycles after a RD, and the PHY may return the data later,
  // so read data counts as in flight while the PHY interface still expects some.
  assign cas_data_idle = data_ok && !rd_expect_i;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [BG_W-1:0] group;
      group = BG_W'(b >> BA_W);
      act_rdy_o[b] = act_allowed && !bank_open_o[b] && bank_act_ok[b] && rrd_ok && faw_ok &&
          pbr2act_ok;
      rd_rdy_o[b] = awake_ok && bank_open_o[b] && bank_cas_ok[b] && ccd_l_ok[group] &&
          wtr_l_ok[group] && ccd_s_ok && wtr_s_ok;
      wr_rdy_o[b] = awake_ok && bank_open_o[b] && bank_cas_ok[b] && ccd_l_ok[group] && ccd_s_ok &&
          rtw_ok;
      pre_rdy_o[b] = awake_ok && bank_pre_ok[b] && ppd_ok;
      refpb_rdy_o[b] = awake_ok && !bank_open_o[b] && bank_refresh_ok[b] && rrd_ok && faw_ok &&
          pbr2pbr_ok;
    end
  end

  assign prea_rdy_o = awake_ok && (&bank_pre_ok) && ppd_ok;
  assign refab_rdy_o = awake_ok && (bank_open_o == '0) && (&bank_refresh_ok);
  // One bit serves MRW, MRR and MPC, so it waits for the MRR's column spacings in every
  // bank group and for tMRD after an MRW, even where only tMRW would bind an MRW.
  assign mrr_cas_ok = ccd_s_ok && wtr_s_ok && (&ccd_l_ok) && (&wtr_l_ok);
  assign mr_rdy_o = awake_ok && mr_ok && mrr_cas_ok;
  assign power_rdy_o = power_ok && (powered_down || (cas_data_idle && all_refresh_done && mrd_ok &&
      mrr_ok && rfcab_ok));

  // idle
  assign data_idle_o = data_zero && !rd_expect_i && !(any_rd || any_wr || any_mrr);
  assign idle_o = data_idle_o && (&bank_refresh_idle) && !(any_refpb || refab);

  // checks
`ifdef YDM_ASSERT_ON
  logic [1:0] legal;
  logic [1:0] alone;
  logic [1:0][2:0] command_class;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [BANK_W-1:0] bank;
      logic [BG_W-1:0] group;
      logic awake;
      bank = {slot_i[s].cmd.bg, slot_i[s].cmd.ba};
      group = slot_i[s].cmd.bg;
      awake = power_zero && !powered_down_q && mrr_zero && rfcab_zero;
      legal[s] = 1'b1;
      alone[s] = 1'b0;
      command_class[s] = 3'd0;
      unique case (slot_i[s].cmd.cmd)
        CMD_ACT: begin
          legal[s] = awake && mrd_zero && bank_act_legal[bank] && rrd_zero && faw_zero &&
              pbr2act_zero;
          command_class[s] = 3'd1;
        end
        CMD_REFPB: begin
          legal[s] = awake && mrd_zero && bank_refresh_legal[bank] && rrd_zero && faw_zero &&
              pbr2pbr_zero;
          command_class[s] = 3'd1;
        end
        CMD_RD: begin
          legal[s] = awake && mrd_zero && bank_cas_legal[bank] && ccd_l_zero[group] &&
              wtr_l_zero[group] && ccd_s_zero && wtr_s_zero;
          command_class[s] = 3'd2;
        end
        CMD_WR: begin
          legal[s] = awake && mrd_zero && bank_cas_legal[bank] && ccd_l_zero[group] &&
              ccd_s_zero && rtw_zero;
          command_class[s] = 3'd2;
        end
        CMD_PRE: begin
          legal[s] = awake && mrd_zero && bank_pre_legal[bank] && ppd_zero;
          command_class[s] = 3'd3;
        end
        CMD_PREA: begin
          legal[s] = awake && mrd_zero && (&bank_pre_legal) && ppd_zero;
          alone[s] = 1'b1;
        end
        CMD_REFAB: begin
          legal[s] = awake && mrd_zero && (bank_open_now == '0) && (&bank_refresh_legal);
          alone[s] = 1'b1;
        end
        CMD_MRW: begin
          legal[s] = awake && mr_zero;
          alone[s] = 1'b1;
        end
        CMD_MPC: begin
          legal[s] = awake && mrd_zero;
          alone[s] = 1'b1;
        end
        CMD_MRR: begin
          legal[s] = awake && mrd_zero && ccd_s_zero && wtr_s_zero;
          alone[s] = 1'b1;
        end
        CMD_PDE: begin
          legal[s] = awake && mrd_zero && data_zero && (&bank_refresh_idle);
          alone[s] = 1'b1;
        end
        CMD_SRE: begin
          legal[s] = awake && mrd_zero && data_zero && (&bank_refresh_idle) &&
              (bank_open_now == '0) && (&bank_precharge_idle);
          alone[s] = 1'b1;
        end
        CMD_PDX, CMD_SRX: begin
          legal[s] = powered_down_q && power_zero;
          alone[s] = 1'b1;
        end
        default: legal[s] = 1'b1;
      endcase
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot_check
    `YDM_ASSERT(command_legal_a, slot_i[s].cmd.valid |-> legal[s])
  end

  `YDM_ASSERT(
      pair_classes_differ_a,
      (slot_i[0].cmd.valid && slot_i[1].cmd.valid) |-> (!alone[0] && !alone[1] && (command_class[0] != command_class[1]) && ({slot_i[0].cmd.bg, slot_i[0].cmd.ba} != {slot_i[1].cmd.bg, slot_i[1].cmd.ba})))
  `YDM_ASSERT(ready_bank_cas_a, ((rd_bank | wr_bank) & ~$past(rd_rdy_o | wr_rdy_o, 2)) == '0)
  `YDM_ASSERT(ready_bank_pre_a, (pre_bank & ~$past(pre_rdy_o, 2)) == '0)
  `YDM_ASSERT(ready_bank_refpb_a, (refpb_bank & ~$past(refpb_rdy_o, 2)) == '0)
`endif

endmodule
