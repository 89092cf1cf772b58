`include "ydm_assert.svh"

module ydm_seq
  import ydm_pkg::*;
#(
    // the channel passes its index for every instance, the sequencer needs none
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned CHANNEL_INDEX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SEQ_DEPTH-1:0][31:0] seq_table_i,
    input logic [NUM_SEQ_ENTRIES-1:0][SEQ_IDX_W-1:0] seq_entry_pc_i,
    input power_cfg_t power_cfg_i,
    input refresh_cfg_t refresh_cfg_i,
    input timing_set_t tset_i,
    input logic start_i,
    input seq_entry_e entry_i,
    input logic [POINT_W-1:0] point_i,
    input logic join_release_i,
    output logic busy_o,
    output logic bus_own_o,
    output logic init_own_o,
    output logic join_o,
    output logic refresh_open_o,
    input logic chan_idle_i,
    input logic req_pending_i,
    input logic [7:0] refresh_debt_i,
    input logic maint_req_i,
    input logic maint_due_i,
    input logic refresh_limit_i,
    input logic upd_pending_i,
    input logic upd_hold_i,
    input logic timing_idle_i,
    input logic data_idle_i,
    output logic pd_wait_o,
    output logic cmd_req_o,
    output phy_cmd_t cmd_o,
    input logic cmd_gnt_i,
    output logic intake_block_o,
    output logic sched_hold_o,
    output logic sched_drain_o,
    output logic tset_load_o,
    output logic [POINT_W-1:0] tset_point_o,
    output power_e power_o,
    output logic phy_freq_req_o,
    output logic [POINT_W-1:0] phy_freq_point_o,
    output ratio_e phy_freq_ratio_o,
    input logic phy_freq_ack_i,
    output logic phy_init_start_o,
    input logic phy_init_done_i,
    output chan_status_t status_o
);

  localparam int unsigned WAIT_W = 11;
  localparam int unsigned IDLE_W = 20;

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_FETCH,
    PH_EXEC,
    PH_WAIT
  } phase_e;

  // timing parameters selectable by OP_WAIT_T
  typedef enum logic [3:0] {
    WT_MRW   = 4'd0,
    WT_MRR   = 4'd1,
    WT_MRD   = 4'd2,
    WT_RP    = 4'd3,
    WT_RPAB  = 4'd4,
    WT_RFCPB = 4'd5,
    WT_RFCAB = 4'd6,
    WT_XP    = 4'd7,
    WT_CKE   = 4'd8,
    WT_XSR   = 4'd9,
    WT_SR    = 4'd10,
    WT_RCD   = 4'd11,
    WT_PPD   = 4'd12
  } wait_param_e;

  phase_e phase_q;
  logic [SEQ_IDX_W-1:0] pc_q;
  seq_instr_t instr_q;
  seq_entry_e entry_q;
  logic [POINT_W-1:0] point_q;
  logic [WAIT_W-1:0] wait_q;

  logic pend_valid_q;
  seq_entry_e pend_entry_q;
  logic [POINT_W-1:0] pend_point_q;
  logic sre_after_pdx_q;

  logic block_q;
  logic hold_q;
  logic freq_req_q;
  logic [POINT_W-1:0] freq_point_q;
  ratio_e freq_ratio_q;
  logic init_start_q;
  power_e power_q;
  logic [POINT_W-1:0] cur_point_q;
  logic init_done_q;
  logic phy_ready_q;
  logic ignored_q;
  logic [IDLE_W-1:0] idle_q;

  logic running;
  logic exec;
  seq_op_e op;

  assign running = (phase_q != PH_IDLE);
  assign exec = (phase_q == PH_EXEC);
  assign op = instr_q.op;

  // timing parameter of OP_WAIT_T
  logic [WAIT_W-1:0] wait_param;

  always_comb begin
    unique case (wait_param_e'(instr_q.mr_data[3:0]))
      WT_MRW:   wait_param = WAIT_W'(tset_i.t_mrw);
      WT_MRR:   wait_param = WAIT_W'(tset_i.t_mrr);
      WT_MRD:   wait_param = WAIT_W'(tset_i.t_mrd);
      WT_RP:    wait_param = WAIT_W'(tset_i.t_rp);
      WT_RPAB:  wait_param = WAIT_W'(tset_i.t_rpab);
      WT_RFCPB: wait_param = WAIT_W'(tset_i.t_rfcpb);
      WT_RFCAB: wait_param = WAIT_W'(tset_i.t_rfcab);
      WT_XP:    wait_param = WAIT_W'(tset_i.t_xp);
      WT_CKE:   wait_param = WAIT_W'(tset_i.t_cke);
      WT_XSR:   wait_param = WAIT_W'(tset_i.t_xsr);
      WT_SR:    wait_param = WAIT_W'(tset_i.t_sr);
      WT_RCD:   wait_param = WAIT_W'(tset_i.t_rcd);
      WT_PPD:   wait_param = WAIT_W'(tset_i.t_ppd);
      default:  wait_param = '0;
    endcase
  end

  // instruction completion
  logic is_cmd;
  logic done;
  logic [WAIT_W-1:0] done_wait;

  assign is_cmd = (op == OP_CMD) || (op == OP_PREA) || (op == OP_REFAB);

  always_comb begin
    done = 1'b1;
    done_wait = WAIT_W'(instr_q.wait_cycles);
    unique case (op)
      OP_CMD, OP_PREA, OP_REFAB: begin
        // the slot cycle of the command counts as one wait cycle
        done = cmd_gnt_i || !phy_ready_q;
        done_wait = WAIT_W'(instr_q.wait_cycles) + 1'b1;
      end
      OP_WAIT_T: done_wait = WAIT_W'(instr_q.wait_cycles) + wait_param;
      // The drain ends with empty queues whatever the refresh debt, because a REFPB every
      // tPBR2PBR after the last CAS would take the switch past its time.
      OP_DRAIN: done = chan_idle_i;
      OP_FREQ: done = freq_req_q && phy_freq_ack_i;
      OP_PHYINIT: done = init_start_q && phy_init_done_i;
      OP_JOIN: done = join_release_i;
      OP_LOAD: done = data_idle_i;
      default: ;
    endcase
  end

  logic advance;
  logic finish;

  assign advance = (exec && done && (done_wait == '0) && (op != OP_END))
      || ((phase_q == PH_WAIT) && (wait_q <= WAIT_W'(1)));
  assign finish = exec && (op == OP_END);

  // idle timers
  logic wake_pd;
  logic wake_sr;
  logic idle_now;
  logic power_step;
  logic pd_wait;
  logic pd_fire;
  logic sr_fire;
  logic refresh_owed;

  assign wake_pd = req_pending_i || upd_pending_i || maint_req_i || maint_due_i || !chan_idle_i;
  assign wake_sr = req_pending_i || upd_pending_i || !chan_idle_i;
  // Power-down entry and exit do not restart the idle count. A refresh that wakes the
  // channel from power-down would otherwise keep it out of self-refresh.
  assign power_step = running && ((entry_q == SEQ_PDE) || (entry_q == SEQ_PDX));
  // An entry launched while an update or retraining is acknowledged waits for the hold and
  // would then issue whatever debt the hold left, so the idle count stops for the whole hold.
  assign idle_now = init_done_q && (!running || power_step) && !pend_valid_q && chan_idle_i
      && !req_pending_i && !upd_pending_i && !upd_hold_i;
  // The refresh request drops for a few cycles after each grant, so the debt itself keeps
  // the channel out of power-down until the refreshes due at the postpone limit are issued.
  assign refresh_owed = refresh_cfg_i.enable && (refresh_debt_i != '0)
      && (refresh_debt_i >= 8'(refresh_cfg_i.postpone_limit));
  // Power-down entry waits for a refresh in progress, which would hold the entry and keep the
  // refresh engine off the bus while more debt accrues. Meanwhile the engine starts no refresh
  // below the postpone limit, because an idle channel pulling in would never reach timing idle.
  assign pd_wait = power_cfg_i.pd_enable && (power_q == PWR_ACTIVE) && !running
      && !maint_due_i && !refresh_owed && (idle_q >= IDLE_W'(power_cfg_i.pd_idle));
  assign pd_fire = pd_wait && !maint_req_i && timing_idle_i;
  assign sr_fire = power_cfg_i.sr_enable && (power_q != PWR_SR) && !maint_req_i
      && (idle_q >= power_cfg_i.sr_idle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (!idle_now) begin
      idle_q <= '0;
    end else if ((power_q != PWR_SR) && (idle_q != '1)) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  // next sequence to launch
  logic launch;
  seq_entry_e launch_entry;
  logic take_pend;
  logic take_sre;
  logic set_sre_after;

  always_comb begin
    launch = 1'b0;
    launch_entry = SEQ_INIT;
    take_pend = 1'b0;
    take_sre = 1'b0;
    set_sre_after = 1'b0;
    if (!running) begin
      if (pend_valid_q) begin
        launch = 1'b1;
        if (power_q == PWR_PD) begin
          launch_entry = SEQ_PDX;
        end else if (power_q == PWR_SR) begin
          launch_entry = SEQ_SRX;
        end else begin
          launch_entry = pend_entry_q;
          take_pend = 1'b1;
        end
      end else if (sre_after_pdx_q) begin
        take_sre = 1'b1;
        if ((power_q == PWR_ACTIVE) && !wake_sr) begin
          launch = 1'b1;
          launch_entry = SEQ_SRE;
        end
      end else if ((power_q == PWR_PD) && wake_pd) begin
        launch = 1'b1;
        launch_entry = SEQ_PDX;
      end else if ((power_q == PWR_SR) && wake_sr) begin
        launch = 1'b1;
        launch_entry = SEQ_SRX;
      end else if (idle_now && sr_fire) begin
        launch = 1'b1;
        if (power_q == PWR_PD) begin
          launch_entry  = SEQ_PDX;
          set_sre_after = 1'b1;
        end else begin
          launch_entry = SEQ_SRE;
        end
      end else if (idle_now && pd_fire) begin
        launch = 1'b1;
        launch_entry = SEQ_PDE;
      end
    end
  end

  // a start from the coordinator waits behind a power sequence, any other overlap is refused
  logic start_refused;

  assign start_refused = start_i
      && (pend_valid_q || (running && ((entry_q == SEQ_INIT) || (entry_q == SEQ_SWITCH))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_entry_q <= SEQ_INIT;
      pend_point_q <= '0;
      sre_after_pdx_q <= 1'b0;
      ignored_q <= 1'b0;
    end else begin
      if (start_i && !start_refused) begin
        pend_valid_q <= 1'b1;
        pend_entry_q <= entry_i;
        pend_point_q <= point_i;
      end else if (take_pend) begin
        pend_valid_q <= 1'b0;
      end
      if (start_refused && (entry_i == SEQ_SWITCH)) begin
        ignored_q <= 1'b1;
      end else if (start_i && (entry_i == SEQ_SWITCH)) begin
        ignored_q <= 1'b0;
      end
      if (set_sre_after) begin
        sre_after_pdx_q <= 1'b1;
      end else if (take_sre || pend_valid_q) begin
        sre_after_pdx_q <= 1'b0;
      end
    end
  end

  // microcode engine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
      pc_q <= '0;
      instr_q <= '0;
      entry_q <= SEQ_INIT;
      point_q <= '0;
      wait_q <= '0;
    end else begin
      unique case (phase_q)
        PH_IDLE: begin
          if (launch) begin
            phase_q <= PH_FETCH;
            entry_q <= launch_entry;
            pc_q <= seq_entry_pc_i[launch_entry];
            if (take_pend) begin
              point_q <= pend_point_q;
            end
          end
        end
        PH_FETCH: begin
          phase_q <= PH_EXEC;
          instr_q <= seq_instr_t'(seq_table_i[pc_q]);
          pc_q <= pc_q + 1'b1;
        end
        PH_EXEC: begin
          if (finish) begin
            phase_q <= PH_IDLE;
          end else if (advance) begin
            instr_q <= seq_instr_t'(seq_table_i[pc_q]);
            pc_q <= pc_q + 1'b1;
          end else if (done) begin
            phase_q <= PH_WAIT;
            wait_q  <= done_wait;
          end
        end
        default: begin
          if (advance) begin
            phase_q <= PH_EXEC;
            instr_q <= seq_instr_t'(seq_table_i[pc_q]);
            pc_q <= pc_q + 1'b1;
          end else begin
            wait_q <= wait_q - 1'b1;
          end
        end
      endcase
    end
  end

  // state set by instructions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= 1'b0;
      hold_q <= 1'b0;
      freq_req_q <= 1'b0;
      freq_point_q <= '0;
      freq_ratio_q <= RATIO_16;
      init_start_q <= 1'b0;
      power_q <= PWR_ACTIVE;
      cur_point_q <= '0;
      init_done_q <= 1'b0;
      phy_ready_q <= 1'b0;
    end else begin
      if (exec) begin
        unique case (op)
          OP_BLOCK: block_q <= 1'b1;
          OP_RELEASE: begin
            block_q <= 1'b0;
            hold_q  <= 1'b0;
          end
          OP_HOLD:  hold_q <= 1'b1;
          OP_FREQ: begin
            // four-phase: raise only while the acknowledge is low, after in-flight commands and
            // once a refresh due at the postpone limit has been issued
            if (!freq_req_q && !phy_freq_ack_i && timing_idle_i && !refresh_limit_i) begin
              freq_req_q   <= 1'b1;
              freq_point_q <= point_q;
              freq_ratio_q <= tset_i.ratio;
            end else if (done) begin
              freq_req_q <= 1'b0;
            end
          end
          OP_PHYINIT: begin
            // The PHY keeps its own lock across a controller reset, so the start carries the
            // point and ratio to initialize at on the frequency target lines.
            if (!init_start_q && !phy_init_done_i) begin
              init_start_q <= 1'b1;
              freq_point_q <= point_q;
              freq_ratio_q <= tset_i.ratio;
            end else if (done) begin
              init_start_q <= 1'b0;
              phy_ready_q  <= 1'b1;
            end
          end
          OP_LOAD: begin
            if (data_idle_i) begin
              cur_point_q <= point_q;
            end
          end
          OP_POWER: begin
            unique case (instr_q.mr_data[1:0])
              2'd1:    power_q <= PWR_PD;
              2'd2:    power_q <= PWR_SR;
              default: power_q <= PWR_ACTIVE;
            endcase
          end
          OP_END: begin
            block_q <= 1'b0;
            hold_q  <= 1'b0;
            if (entry_q == SEQ_INIT) begin
              init_done_q <= 1'b1;
            end
          end
          default:  ;
        endcase
      end
    end
  end

  // command request
  always_comb begin
    cmd_o = '0;
    cmd_o.valid = 1'b1;
    cmd_o.mr_addr = instr_q.mr_addr;
    cmd_o.mr_data = instr_q.mr_data;
    unique case (op)
      OP_PREA:  cmd_o.cmd = CMD_PREA;
      OP_REFAB: cmd_o.cmd = CMD_REFAB;
      default:  cmd_o.cmd = instr_q.cmd;
    endcase
  end

  // The device takes no command before its first PHY initialization handshake, so a table
  // that places one ahead of OP_PHYINIT has it skipped rather than issued.
  assign cmd_req_o = exec && is_cmd && phy_ready_q;

  // outputs
  assign bus_own_o = running && !(exec && ((op == OP_DRAIN) || (op == OP_HOLD)));
  assign init_own_o = bus_own_o && (entry_q == SEQ_INIT);
  assign busy_o = running || pend_valid_q;
  assign join_o = exec && (op == OP_JOIN);
  // refreshes that fall due go on while a switch waits at the join or to raise its request
  assign refresh_open_o = exec && (entry_q == SEQ_SWITCH)
      && ((op == OP_JOIN) || ((op == OP_FREQ) && !freq_req_q && refresh_limit_i));
  assign intake_block_o = block_q;
  assign sched_hold_o = hold_q || (exec && (op == OP_HOLD));
  assign sched_drain_o = exec && (op == OP_DRAIN);
  // the set changes only once the data of every earlier RD and WR has passed
  assign tset_load_o = exec && (op == OP_LOAD) && data_idle_i;
  assign tset_point_o = point_q;
  assign power_o = power_q;
  assign pd_wait_o = idle_now && pd_wait;
  assign phy_freq_req_o = freq_req_q;
  assign phy_freq_point_o = freq_point_q;
  assign phy_freq_ratio_o = freq_ratio_q;
  assign phy_init_start_o = init_start_q;

  always_comb begin
    status_o = '0;
    status_o.point = cur_point_q;
    status_o.power = power_q;
    status_o.seq_busy = busy_o;
    status_o.init_done = init_done_q;
    status_o.switch_ignored = ignored_q;
  end

  logic unused_inputs;
  assign unused_inputs = ^{tset_i, refresh_cfg_i, instr_q.mr_data[7:4]};

  // one command at a time, held until granted
  `YDM_ASSERT(cmd_gnt_with_req_a, cmd_gnt_i |-> cmd_req_o)
  `YDM_ASSERT(cmd_req_stable_a, (cmd_req_o && !cmd_gnt_i) |=> (cmd_req_o && $stable(cmd_o)))
  `YDM_ASSERT(cmd_gap_after_gnt_a, cmd_gnt_i |=> !cmd_req_o)

  // phy handshakes
  `YDM_ASSERT(freq_req_held_a, (phy_freq_req_o && !phy_freq_ack_i) |=> phy_freq_req_o)
  `YDM_ASSERT(freq_req_stable_a, (phy_freq_req_o && !phy_freq_ack_i) |=> ($stable(phy_freq_point_o)
                                 && $stable(phy_freq_ratio_o)))
  `YDM_ASSERT(init_start_held_a, (phy_init_start_o && !phy_init_done_i) |=> phy_init_start_o)

  // sequencer state
  `YDM_ASSERT(join_only_running_a, join_o |-> busy_o)
  `YDM_ASSERT(refresh_open_owned_a, refresh_open_o |-> bus_own_o)
  `YDM_ASSERT(freq_req_below_limit_a, (phy_freq_req_o && !$past(phy_freq_req_o)) |-> !$past(
              refresh_limit_i))
  `YDM_ASSERT(bus_only_running_a, bus_own_o |-> busy_o)
  `YDM_ASSERT(drain_only_running_a, (sched_drain_o || sched_hold_o) |-> busy_o)
  `YDM_ASSERT(load_only_running_a, tset_load_o |-> busy_o)
  `YDM_ASSERT_KNOWN(busy_known_a, busy_o)

endmodule
