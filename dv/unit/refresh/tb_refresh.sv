module tb_refresh
  import ydm_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // refresh settings
    input  logic                    enable_i,
    input  logic                    per_bank_i,
    input  logic [             5:0] postpone_limit_i,
    input  logic [             3:0] pullin_limit_i,
    input  logic [            15:0] fallback_cycles_i,
    input  logic                    temp_enable_i,
    input  logic [            23:0] temp_interval_i,
    input  logic [   MR_ADDR_W-1:0] temp_mr_addr_i,
    input  logic [   MR_DATA_W-1:0] temp_mask_i,
    input  logic [             2:0] temp_shift_i,
    input  logic [            23:0] derate_i,
    input  logic                    cal_enable_i,
    input  logic [            23:0] cal_interval_i,
    input  logic [             5:0] cal_seq_entry_i,
    input  logic [SEQ_DEPTH*32-1:0] seq_table_i,
    // timing set fields that the engine reads
    input  logic [            15:0] t_refi_i,
    input  logic [             7:0] t_rfcpb_i,
    input  logic [             7:0] t_rfcab_i,
    input  logic [             7:0] t_pbr2pbr_i,
    input  logic [             7:0] t_ras_i,
    input  logic [             7:0] t_rp_i,
    input  logic [             7:0] t_rpab_i,
    input  logic [             7:0] t_wr_i,
    input  logic [             5:0] wl_i,
    input  logic [             7:0] t_rtp_i,
    input  logic [             7:0] t_wtr_l_i,
    input  logic [             7:0] t_mrd_i,
    input  logic [             7:0] t_rtw_i,
    input  logic [             7:0] t_rrd_i,
    input  logic [             7:0] t_faw_i,
    input  logic [             1:0] ratio_i,
    // issued commands
    input  logic [             1:0] slot_valid_i,
    input  logic [             7:0] slot_cmd_i,
    input  logic [             7:0] slot_bank_i,
    input  logic [   NUM_BANKS-1:0] hit_pending_i,
    input  logic [   NUM_BANKS-1:0] bank_open_i,
    input  logic                    chan_idle_i,
    input  logic                    read_near_i,
    input  logic                    init_done_i,
    input  logic [             1:0] power_i,
    input  logic                    seq_busy_i,
    input  logic                    pd_wait_i,
    input  logic                    due_only_i,
    input  logic                    mrr_valid_i,
    input  logic [   MR_DATA_W-1:0] mrr_data_i,
    output logic                    maint_req_o,
    output logic [             3:0] maint_cmd_o,
    output logic [      BANK_W-1:0] maint_bank_o,
    output logic [   MR_ADDR_W-1:0] maint_mr_addr_o,
    output logic [   MR_DATA_W-1:0] maint_mr_data_o,
    output logic                    maint_urgent_o,
    input  logic                    maint_gnt_i,
    output logic [   NUM_BANKS-1:0] bank_block_o,
    output logic                    act_block_o,
    output logic [             7:0] debt_o,
    output logic                    limit_o,
    output logic                    limit_low_o,
    output logic                    maint_due_o
);

  // the design sees no clock edge before the testbench drives its reset, whatever the random
  // initial values of the ports
  logic clk_enable;
  logic clk;

  initial clk_enable = 1'b0;
  always @(negedge clk_i) clk_enable <= 1'b1;
  assign clk = clk_i && clk_enable;

  refresh_cfg_t refresh_cfg;
  timing_set_t tset;
  slot_cmd_t [1:0] slot;
  phy_cmd_t maint_cmd;

  always_comb begin
    refresh_cfg = '0;
    refresh_cfg.enable = enable_i;
    refresh_cfg.per_bank = per_bank_i;
    refresh_cfg.postpone_limit = postpone_limit_i;
    refresh_cfg.pullin_limit = pullin_limit_i;
    refresh_cfg.fallback_cycles = fallback_cycles_i;
    refresh_cfg.paydown_threshold = 6'd3;
    refresh_cfg.temp_enable = temp_enable_i;
    refresh_cfg.temp_interval = temp_interval_i;
    refresh_cfg.temp_mr_addr = temp_mr_addr_i;
    refresh_cfg.temp_mask = temp_mask_i;
    refresh_cfg.temp_shift = temp_shift_i;
    refresh_cfg.derate = derate_i;
    refresh_cfg.cal_enable = cal_enable_i;
    refresh_cfg.cal_interval = cal_interval_i;
    refresh_cfg.cal_seq_entry = cal_seq_entry_i;

    tset = '0;
    tset.t_refi = t_refi_i;
    tset.t_rfcpb = t_rfcpb_i;
    tset.t_rfcab = t_rfcab_i;
    tset.t_pbr2pbr = t_pbr2pbr_i;
    tset.t_ras = t_ras_i;
    tset.t_rp = t_rp_i;
    tset.t_rpab = t_rpab_i;
    tset.t_wr = t_wr_i;
    tset.wl = wl_i;
    tset.t_rtp = t_rtp_i;
    tset.t_wtr_l = t_wtr_l_i;
    tset.t_mrd = t_mrd_i;
    tset.t_rtw = t_rtw_i;
    tset.t_rrd = t_rrd_i;
    tset.t_faw = t_faw_i;
    tset.ratio = ratio_e'(ratio_i);

    slot = '0;
    for (int s = 0; s < 2; s++) begin
      slot[s].cmd.valid = slot_valid_i[s];
      slot[s].cmd.cmd = cmd_e'(slot_cmd_i[4*s+:4]);
      slot[s].cmd.bg = slot_bank_i[4*s+2+:2];
      slot[s].cmd.ba = slot_bank_i[4*s+:2];
    end
  end

  ydm_refresh u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_ni),
      .refresh_cfg_i (refresh_cfg),
      .seq_table_i   (seq_table_i),
      .tset_i        (tset),
      .slot_i        (slot),
      .hit_pending_i (hit_pending_i),
      .bank_open_i   (bank_open_i),
      .chan_idle_i   (chan_idle_i),
      .read_near_i   (read_near_i),
      .init_done_i   (init_done_i),
      .power_i       (power_e'(power_i)),
      .seq_busy_i    (seq_busy_i),
      .pd_wait_i     (pd_wait_i),
      .due_only_i    (due_only_i),
      .mrr_valid_i   (mrr_valid_i),
      .mrr_data_i    (mrr_data_i),
      .maint_req_o   (maint_req_o),
      .maint_cmd_o   (maint_cmd),
      .maint_urgent_o(maint_urgent_o),
      .maint_gnt_i   (maint_gnt_i),
      .bank_block_o  (bank_block_o),
      .act_block_o   (act_block_o),
      .debt_o        (debt_o),
      .limit_o       (limit_o),
      .limit_low_o   (limit_low_o),
      .maint_due_o   (maint_due_o)
  );

  assign maint_cmd_o = maint_cmd.cmd;
  assign maint_bank_o = {maint_cmd.bg, maint_cmd.ba};
  assign maint_mr_addr_o = maint_cmd.mr_addr;
  assign maint_mr_data_o = maint_cmd.mr_data;

endmodule
