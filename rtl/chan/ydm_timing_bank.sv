`include "ydm_assert.svh"

module ydm_timing_bank
  import ydm_pkg::*;
  import ydm_timing_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // each bank uses only its own spacings
    /* verilator lint_off UNUSEDSIGNAL */
    input  spacing_set_t             spacing_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     act_i,
    input  logic         [ROW_W-1:0] act_row_i,
    input  logic                     rd_i,
    input  logic                     wr_i,
    input  logic                     pre_i,
    input  logic                     prea_i,
    input  logic                     refpb_i,
    input  logic                     refab_i,
    input  logic                     init_i,
    output logic                     open_o,
    output logic         [ROW_W-1:0] row_o,
    output logic                     act_ok_o,
    output logic                     cas_ok_o,
    output logic                     pre_ok_o,
    output logic                     refresh_ok_o,
    output logic                     refresh_done_o,
    output logic                     open_now_o,
    output logic                     act_legal_o,
    output logic                     cas_legal_o,
    output logic                     pre_legal_o,
    output logic                     refresh_legal_o,
    output logic                     refresh_idle_o,
    output logic                     precharge_idle_o
);

  logic             open_q;
  logic [ROW_W-1:0] row_q;
  logic             close;

  logic rcd_ok, ras_ok, rp_ok, rc_ok, rtp_ok, wr_ok, rfc_ok;
  logic rcd_zero, ras_zero, rp_zero, rc_zero, rtp_zero, wr_zero, rfc_zero;

  assign close = pre_i || prea_i;

  // open row, closed by the device reset of a phy initialization too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      row_q  <= '0;
    end else if (act_i) begin
      open_q <= 1'b1;
      row_q  <= act_row_i;
    end else if (close || init_i) begin
      open_q <= 1'b0;
    end
  end

  assign open_o = act_i || (open_q && !close);
  assign row_o  = act_i ? act_row_i : row_q;

  // spacing counters
  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_rcd (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (act_i),
      .value_i(spacing_i.rcd.value),
      .blocks_i (spacing_i.rcd.blocks),
      .ok_o   (rcd_ok),
      .zero_o (rcd_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_ras (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (act_i),
      .value_i(spacing_i.ras.value),
      .blocks_i (spacing_i.ras.blocks),
      .ok_o   (ras_ok),
      .zero_o (ras_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_rp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (close),
      .value_i(prea_i ? spacing_i.rpab.value : spacing_i.rp.value),
      .blocks_i (prea_i ? spacing_i.rpab.blocks : spacing_i.rp.blocks),
      .ok_o   (rp_ok),
      .zero_o (rp_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_rc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (act_i),
      .value_i(spacing_i.rc.value),
      .blocks_i (spacing_i.rc.blocks),
      .ok_o   (rc_ok),
      .zero_o (rc_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_rtp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (rd_i),
      .value_i(spacing_i.rtp.value),
      .blocks_i (spacing_i.rtp.blocks),
      .ok_o   (rtp_ok),
      .zero_o (rtp_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_wr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (wr_i),
      .value_i(spacing_i.wr_recovery.value),
      .blocks_i (spacing_i.wr_recovery.blocks),
      .ok_o   (wr_ok),
      .zero_o (wr_zero)
  );

  ydm_timing_cnt #(
      .WIDTH(SPACE_W)
  ) u_rfc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (refpb_i || refab_i),
      .value_i(refab_i ? spacing_i.rfcab.value : spacing_i.rfcpb.value),
      .blocks_i (refab_i ? spacing_i.rfcab.blocks : spacing_i.rfcpb.blocks),
      .ok_o   (rfc_ok),
      .zero_o (rfc_zero)
  );

  // two cycles ahead
  assign act_ok_o         = rp_ok && rc_ok && rfc_ok;
  assign cas_ok_o         = rcd_ok;
  assign pre_ok_o         = ras_ok && rtp_ok && wr_ok;
  assign refresh_ok_o     = rp_ok && rc_ok && rfc_ok;
  assign refresh_done_o   = rfc_ok;

  // this cycle, from registered state only
  assign open_now_o       = open_q;
  assign act_legal_o      = !open_q && rp_zero && rc_zero && rfc_zero;
  assign cas_legal_o      = open_q && rcd_zero;
  assign pre_legal_o      = ras_zero && rtp_zero && wr_zero;
  assign refresh_legal_o  = !open_q && rp_zero && rc_zero && rfc_zero;
  assign refresh_idle_o   = rfc_zero;
  assign precharge_idle_o = rp_zero;

  // checks
  `YDM_ASSERT(one_row_command_a, $onehot0({act_i, close, refpb_i || refab_i}))
  `YDM_ASSERT(no_activate_in_init_a, init_i |-> !act_i)

endmodule
