module tb_seq
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 2,
    parameter int unsigned NUM_PORTS = 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // program
    input  logic [             SEQ_DEPTH*32-1:0] seq_table_i,
    input  logic [NUM_SEQ_ENTRIES*SEQ_IDX_W-1:0] seq_entry_pc_i,
    input  logic                                 pd_enable_i,
    input  logic [                         15:0] pd_idle_i,
    input  logic                                 sr_enable_i,
    input  logic [                         19:0] sr_idle_i,
    input  logic [                          5:0] paydown_threshold_i,
    // per point: ratio and a few timing values
    input  logic [             NUM_POINTS*2-1:0] point_ratio_i,
    input  logic [             NUM_POINTS*8-1:0] point_t_mrw_i,
    input  logic [                          7:0] t_rpab_i,
    input  logic [                          7:0] t_xp_i,
    input  logic [                          7:0] t_cke_i,
    input  logic [                          9:0] t_xsr_i,
    input  logic [                          7:0] t_sr_i,
    // coordinator
    input  logic                                 init_req_i,
    input  logic                                 switch_req_i,
    input  logic [                  POINT_W-1:0] switch_point_i,
    input  logic                                 drain_req_i,
    input  logic [                NUM_PORTS-1:0] port_idle_i,
    output logic                                 cfg_state_o,
    output logic                                 intake_stop_o,
    output logic                                 switch_busy_o,
    output logic                                 switch_ignored_o,
    output logic [                  POINT_W-1:0] cur_point_o,
    output logic                                 join_release_o,
    // per channel
    input  logic [             NUM_CHANNELS-1:0] chan_idle_i,
    input  logic [             NUM_CHANNELS-1:0] req_pending_i,
    input  logic [           NUM_CHANNELS*8-1:0] refresh_debt_i,
    input  logic [             NUM_CHANNELS-1:0] maint_req_i,
    input  logic [             NUM_CHANNELS-1:0] maint_due_i,
    input  logic [             NUM_CHANNELS-1:0] refresh_limit_i,
    input  logic [             NUM_CHANNELS-1:0] upd_pending_i,
    input  logic [             NUM_CHANNELS-1:0] upd_hold_i,
    input  logic [             NUM_CHANNELS-1:0] timing_idle_i,
    input  logic [             NUM_CHANNELS-1:0] data_idle_i,
    input  logic [             NUM_CHANNELS-1:0] cmd_gnt_i,
    input  logic [             NUM_CHANNELS-1:0] phy_freq_ack_i,
    input  logic [             NUM_CHANNELS-1:0] phy_init_done_i,
    output logic [             NUM_CHANNELS-1:0] busy_o,
    output logic [             NUM_CHANNELS-1:0] bus_own_o,
    output logic [             NUM_CHANNELS-1:0] init_own_o,
    output logic [             NUM_CHANNELS-1:0] pd_wait_o,
    output logic [             NUM_CHANNELS-1:0] join_o,
    output logic [             NUM_CHANNELS-1:0] refresh_open_o,
    output logic [             NUM_CHANNELS-1:0] cmd_req_o,
    output logic [           NUM_CHANNELS*4-1:0] cmd_o,
    output logic [           NUM_CHANNELS*8-1:0] cmd_mr_addr_o,
    output logic [           NUM_CHANNELS*8-1:0] cmd_mr_data_o,
    output logic [             NUM_CHANNELS-1:0] intake_block_o,
    output logic [             NUM_CHANNELS-1:0] sched_hold_o,
    output logic [             NUM_CHANNELS-1:0] sched_drain_o,
    output logic [             NUM_CHANNELS-1:0] tset_load_o,
    output logic [           NUM_CHANNELS*2-1:0] tset_point_o,
    output logic [           NUM_CHANNELS*2-1:0] power_o,
    output logic [             NUM_CHANNELS-1:0] phy_freq_req_o,
    output logic [           NUM_CHANNELS*2-1:0] phy_freq_point_o,
    output logic [           NUM_CHANNELS*2-1:0] phy_freq_ratio_o,
    output logic [             NUM_CHANNELS-1:0] phy_init_start_o,
    output logic [           NUM_CHANNELS*2-1:0] status_point_o,
    output logic [             NUM_CHANNELS-1:0] status_init_done_o,
    output logic [             NUM_CHANNELS-1:0] status_ignored_o
);

  // the design sees no clock edge before the testbench drives its reset, whatever the random
  // initial values of the ports
  logic clk_enable;
  logic clk;

  initial clk_enable = 1'b0;
  always @(negedge clk_i) clk_enable <= 1'b1;
  assign clk = clk_i && clk_enable;

  logic [NUM_CHANNELS-1:0] seq_start;
  seq_entry_e seq_entry;
  logic [POINT_W-1:0] seq_point;
  logic join_release;
  power_cfg_t power_cfg;
  refresh_cfg_t refresh_cfg;

  always_comb begin
    power_cfg = '0;
    power_cfg.pd_enable = pd_enable_i;
    power_cfg.pd_idle = pd_idle_i;
    power_cfg.sr_enable = sr_enable_i;
    power_cfg.sr_idle = sr_idle_i;
    refresh_cfg = '0;
    refresh_cfg.paydown_threshold = paydown_threshold_i;
  end

  ydm_opctl #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_PORTS   (NUM_PORTS)
  ) u_opctl (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .init_req_i      (init_req_i),
      .switch_req_i    (switch_req_i),
      .switch_point_i  (switch_point_i),
      .drain_req_i     (drain_req_i),
      .seq_busy_i      (busy_o),
      .seq_join_i      (join_o),
      .chan_empty_i    (chan_idle_i),
      .port_idle_i     (port_idle_i),
      .seq_start_o     (seq_start),
      .seq_entry_o     (seq_entry),
      .seq_point_o     (seq_point),
      .join_release_o  (join_release),
      .cfg_state_o     (cfg_state_o),
      .intake_stop_o   (intake_stop_o),
      .switch_busy_o   (switch_busy_o),
      .switch_ignored_o(switch_ignored_o),
      .cur_point_o     (cur_point_o)
  );

  assign join_release_o = join_release;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    timing_set_t active_q;
    timing_set_t loaded;
    phy_cmd_t cmd;
    power_e power;
    ratio_e freq_ratio;
    chan_status_t status;

    // active timing set, replaced only by the load step as in the timing engine
    always_comb begin
      loaded = '0;
      loaded.t_mrw = point_t_mrw_i[8*tset_point_o[2*c+:2]+:8];
      loaded.t_rpab = t_rpab_i;
      loaded.t_xp = t_xp_i;
      loaded.t_cke = t_cke_i;
      loaded.t_xsr = t_xsr_i;
      loaded.t_sr = t_sr_i;
      loaded.ratio = ratio_e'(point_ratio_i[2*tset_point_o[2*c+:2]+:2]);
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q <= '0;
      end else if (tset_load_o[c]) begin
        active_q <= loaded;
      end
    end

    ydm_seq #(
        .CHANNEL_INDEX(c)
    ) u_seq (
        .clk_i           (clk),
        .rst_ni          (rst_ni),
        .seq_table_i     (seq_table_i),
        .seq_entry_pc_i  (seq_entry_pc_i),
        .power_cfg_i     (power_cfg),
        .refresh_cfg_i   (refresh_cfg),
        .tset_i          (active_q),
        .start_i         (seq_start[c]),
        .entry_i         (seq_entry),
        .point_i         (seq_point),
        .join_release_i  (join_release),
        .busy_o          (busy_o[c]),
        .bus_own_o       (bus_own_o[c]),
        .init_own_o      (init_own_o[c]),
        .join_o          (join_o[c]),
        .refresh_open_o  (refresh_open_o[c]),
        .chan_idle_i     (chan_idle_i[c]),
        .req_pending_i   (req_pending_i[c]),
        .refresh_debt_i  (refresh_debt_i[8*c+:8]),
        .maint_req_i     (maint_req_i[c]),
        .maint_due_i     (maint_due_i[c]),
        .refresh_limit_i (refresh_limit_i[c]),
        .upd_pending_i   (upd_pending_i[c]),
        .upd_hold_i      (upd_hold_i[c]),
        .timing_idle_i   (timing_idle_i[c]),
        .data_idle_i     (data_idle_i[c]),
        .pd_wait_o       (pd_wait_o[c]),
        .cmd_req_o       (cmd_req_o[c]),
        .cmd_o           (cmd),
        .cmd_gnt_i       (cmd_gnt_i[c]),
        .intake_block_o  (intake_block_o[c]),
        .sched_hold_o    (sched_hold_o[c]),
        .sched_drain_o   (sched_drain_o[c]),
        .tset_load_o     (tset_load_o[c]),
        .tset_point_o    (tset_point_o[2*c+:2]),
        .power_o         (power),
        .phy_freq_req_o  (phy_freq_req_o[c]),
        .phy_freq_point_o(phy_freq_point_o[2*c+:2]),
        .phy_freq_ratio_o(freq_ratio),
        .phy_freq_ack_i  (phy_freq_ack_i[c]),
        .phy_init_start_o(phy_init_start_o[c]),
        .phy_init_done_i (phy_init_done_i[c]),
        .status_o        (status)
    );

    assign cmd_o[4*c+:4] = cmd.cmd;
    assign cmd_mr_addr_o[8*c+:8] = cmd.mr_addr;
    assign cmd_mr_data_o[8*c+:8] = cmd.mr_data;
    assign power_o[2*c+:2] = power;
    assign phy_freq_ratio_o[2*c+:2] = freq_ratio;
    assign status_point_o[2*c+:2] = status.point;
    assign status_init_done_o[c] = status.init_done;
    assign status_ignored_o[c] = status.switch_ignored;
  end

endmodule
