module ydm_channel_cover
  import ydm_pkg::*;
#(
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic seq_start_i,
    input seq_entry_e seq_entry_i,
    input logic seq_busy_i,
    input logic [WRQ_W:0] wr_count_i,
    input logic at_limit_i,
    input logic maint_req_i,
    input logic maint_gnt_i,
    input logic maint_urgent_i,
    input phy_cmd_t maint_cmd_i,
    input logic [NUM_BANKS-1:0] hit_pending_i,
    input logic phy_upd_req_i,
    input ratio_e ratio_i,
    input logic phy_rddata_valid_i,
    input phy_cmd_t [1:0] phy_cmd_i
);

  // a switch runs from its start until the sequencer is idle again
  logic switch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_q <= 1'b0;
    end else if (seq_start_i) begin
      switch_q <= seq_entry_i == SEQ_SWITCH;
    end else if (!seq_busy_i) begin
      switch_q <= 1'b0;
    end
  end

  switch_full_debt_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      seq_start_i && (seq_entry_i == SEQ_SWITCH) && (wr_count_i == (WRQ_W + 1)'(WRQ_DEPTH))
      && at_limit_i);

  hits_meet_refresh_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      maint_req_i && maint_gnt_i && maint_urgent_i
      && (maint_cmd_i.cmd inside {CMD_PRE, CMD_REFPB})
      && hit_pending_i[{maint_cmd_i.bg, maint_cmd_i.ba}]);

  update_mid_switch_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      switch_q && seq_busy_i && phy_upd_req_i);

  // read data at each ratio
  ratio_16_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      phy_rddata_valid_i && (ratio_i == RATIO_16));
  ratio_8_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      phy_rddata_valid_i && (ratio_i == RATIO_8));
  ratio_4_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      phy_rddata_valid_i && (ratio_i == RATIO_4));

  // power commands in either slot
  logic [3:0] power_cmd;

  always_comb begin
    power_cmd = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (phy_cmd_i[slot].valid) begin
        power_cmd[0] |= phy_cmd_i[slot].cmd == CMD_PDE;
        power_cmd[1] |= phy_cmd_i[slot].cmd == CMD_PDX;
        power_cmd[2] |= phy_cmd_i[slot].cmd == CMD_SRE;
        power_cmd[3] |= phy_cmd_i[slot].cmd == CMD_SRX;
      end
    end
  end

  power_down_entry_c: cover property (@(posedge clk_i) disable iff (!rst_ni) power_cmd[0]);
  power_down_exit_c: cover property (@(posedge clk_i) disable iff (!rst_ni) power_cmd[1]);
  self_refresh_entry_c: cover property (@(posedge clk_i) disable iff (!rst_ni) power_cmd[2]);
  self_refresh_exit_c: cover property (@(posedge clk_i) disable iff (!rst_ni) power_cmd[3]);

endmodule

bind ydm_channel ydm_channel_cover #(
    .WRQ_DEPTH(WRQ_DEPTH)
) u_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .seq_start_i       (seq_start_i),
    .seq_entry_i       (seq_entry_i),
    .seq_busy_i        (seq_busy_o),
    .wr_count_i        (wr_count),
    .at_limit_i        (u_refresh.at_limit),
    .maint_req_i       (maint_req),
    .maint_gnt_i       (maint_gnt),
    .maint_urgent_i    (maint_urgent),
    .maint_cmd_i       (maint_cmd),
    .hit_pending_i     (hit_pending),
    .phy_upd_req_i     (phy_upd_req_i),
    .ratio_i           (tset.ratio),
    .phy_rddata_valid_i(phy_rddata_valid_i),
    .phy_cmd_i         (phy_cmd_o)
);
