`include "ydm_assert.svh"

module ydm_phy_if
  import ydm_pkg::*;
  import ydm_ecc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    // the window is checked by an assertion, the lock timeout and most timings belong elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input phy_cfg_t phy_cfg_i,
    input timing_set_t tset_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input slot_cmd_t [1:0] slot_i,
    input logic ecc_en_i,
    input ecc_slot_t [1:0] ecc_slot_i,
    input ecc_wr_t ecc_wr_i,
    output logic ecc_wr_ready_o,
    output phy_cmd_t [1:0] phy_cmd_o,
    output logic wd_start_o,
    input logic phy_rddata_valid_i,
    input logic [PHY_DATA_W-1:0] phy_rddata_i,
    output logic rd_fill_valid_o,
    output rb_owner_t rd_fill_owner_o,
    output logic rd_fill_merge_o,
    output logic [RB_FILL_COPIES-1:0] rd_fill_select_o,
    output logic [PIECE_W-1:0] rd_fill_data_o,
    output logic rd_fill_error_o,
    output logic [ECC_WORDS-1:0] rd_fill_poison_o,
    output logic ecc_retire_o,
    output logic ecc_fill_o,
    output logic [PIECE_W-1:0] ecc_fill_data_o,
    output logic ecc_update_o,
    output ecc_group_t ecc_update_group_o,
    output ecc_wr_t ecc_update_wr_o,
    output logic ecc_read_o,
    output logic [ECC_LINE_W-1:0] ecc_line_o,
    output logic [ECC_WORD_IDX_W-1:0] ecc_read_word_o,
    input logic [ECC_PIECE_CHECK_W-1:0] ecc_check_i,
    output ecc_event_t ecc_event_o,
    output logic mrr_valid_o,
    output logic [MR_DATA_W-1:0] mrr_data_o,
    input logic seq_busy_i,
    input power_e power_i,
    input logic [NUM_BANKS-1:0] bank_open_i,
    input logic timing_idle_i,
    input logic refresh_limit_i,
    input logic phy_upd_req_i,
    output logic phy_upd_ack_o,
    input logic phy_retrain_req_i,
    output logic phy_retrain_ack_o,
    output logic upd_hold_o,
    output logic upd_pending_o,
    output logic upd_prea_o,
    output logic rd_expect_o,
    output logic idle_o
);

  localparam int unsigned CHECK_WR_DEPTH = 8;
  localparam int unsigned CHECK_WR_CNT_W = $clog2(CHECK_WR_DEPTH + 1);
  localparam int unsigned LAT_W = $bits(tset_i.wl);
  localparam int unsigned LINE_LEN = 2 ** LAT_W - 1;
  localparam int unsigned SEG_W = 64;
  localparam int unsigned NUM_SEGS = PIECE_W / SEG_W;
  localparam int unsigned PHY_SEGS = PHY_DATA_W / SEG_W;
  localparam int unsigned HALF_SEGS = PHY_SEGS / 2;
  localparam int unsigned GROUP_W = 3;
  localparam int unsigned WINDOW_W = $bits(phy_cfg_i.upd_window);

  // With ecc off every ecc field is zero, so the fifo runs as without them.
  typedef struct packed {
    logic                  mrr;
    rb_owner_t             owner;
    logic                  data_rd;
    logic                  check_rd;
    logic                  check_wr;
    logic                  fill;
    logic [ECC_LINE_W-1:0] line;
    logic [ECC_WORDS-1:0]  need;
    dram_addr_t            addr;
  } rd_order_t;

  typedef enum logic [1:0] {
    UPD_IDLE = 2'd0,
    UPD_HOLD = 2'd1,
    UPD_ACK  = 2'd2
  } upd_state_e;

  // issued commands
  logic [1:0] rd_on_slot;
  logic [1:0] wr_on_slot;
  logic [1:0] check_wr_on_slot;
  logic any_cmd;
  logic order_push;
  rd_order_t order_in;
  rd_order_t order_head;
  logic order_empty;
  logic order_pop;

  // read data alignment
  logic [GROUP_W-1:0] group_d, group_q;
  logic [GROUP_W-1:0] last_group;
  logic in_last_q;
  logic data_last_d, data_last_q;
  logic [RB_FILL_COPIES-1:0] fill_select_q;
  logic last_data;
  logic [NUM_SEGS-2:0][SEG_W-1:0] assembly_q;
  logic [NUM_SEGS-1:0] seg_load;
  logic [NUM_SEGS-1:0][SEG_W-1:0] seg_lane;
  logic [NUM_SEGS-1:0] seg_from_phy;
  logic [PIECE_W-1:0] piece;

  // ecc cache side
  logic check_wr_head;
  ecc_wr_t check_wr_payload;
  logic [CHECK_WR_CNT_W-1:0] check_wr_count;
  logic mrr_valid_q;
  logic [MR_DATA_W-1:0] mrr_data_q;

  // write latency
  logic [LINE_LEN-1:0] wr_line_q;
  logic [GROUP_W-1:0] wr_burst_q;
  logic [LINE_LEN-1:0] wr_line_live;
  logic wr_in_flight;

  // update arbiter
  upd_state_e upd_state_d, upd_state_q;
  logic retrain_d, retrain_q;
  logic req_any;
  logic can_hold;
  logic quiet;
  logic kind_req;
  logic other_req;

  assign phy_cmd_o[0] = slot_i[0].cmd;
  assign phy_cmd_o[1] = slot_i[1].cmd;

  for (genvar k = 0; k < 2; k++) begin : g_slot
    assign rd_on_slot[k] = slot_i[k].cmd.valid &&
        ((slot_i[k].cmd.cmd == CMD_RD) || (slot_i[k].cmd.cmd == CMD_MRR));
    assign wr_on_slot[k] = slot_i[k].cmd.valid && (slot_i[k].cmd.cmd == CMD_WR);
    assign check_wr_on_slot[k] = ecc_en_i && wr_on_slot[k] && ecc_slot_i[k].check;
  end

  assign any_cmd = slot_i[0].cmd.valid || slot_i[1].cmd.valid;

  // read order, owner or mrr marker per read command, and the check wrs between them
  logic cas_slot;
  logic [ECC_WORDS-1:0] ecc_need;
  logic [ECC_LINE_W-1:0] ecc_line;
  logic ecc_check_slot;
  logic ecc_fill;
  logic is_rd;

  assign order_push = (|rd_on_slot) || (|check_wr_on_slot);
  assign cas_slot = !(rd_on_slot[0] || check_wr_on_slot[0]);
  assign is_rd = slot_i[cas_slot].cmd.cmd == CMD_RD;
  assign ecc_check_slot = ecc_en_i && ecc_slot_i[cas_slot].check;
  assign ecc_fill = ecc_en_i && ecc_slot_i[cas_slot].fill;
  assign ecc_line = ecc_en_i ? ecc_slot_i[cas_slot].line : '0;
  assign ecc_need = ecc_en_i ? ecc_slot_i[cas_slot].need : '0;

  always_comb begin
    order_in          = '0;
    order_in.mrr      = slot_i[cas_slot].cmd.cmd == CMD_MRR;
    order_in.owner    = slot_i[cas_slot].owner;
    order_in.data_rd  = ecc_en_i && is_rd && !ecc_check_slot;
    order_in.check_rd = is_rd && ecc_check_slot;
    order_in.check_wr = |check_wr_on_slot;
    order_in.fill     = ecc_fill && is_rd && !ecc_check_slot;
    order_in.line     = ecc_line;
    order_in.need     = is_rd && !ecc_check_slot ? ecc_need : '0;
    if (ecc_en_i) begin
      order_in.addr = '{
          row: slot_i[cas_slot].cmd.row,
          bg: slot_i[cas_slot].cmd.bg,
          ba: slot_i[cas_slot].cmd.ba,
          col: slot_i[cas_slot].cmd.col
      };
    end
  end

  ydm_fifo_head #(
      .data_t(rd_order_t),
      .DEPTH (PHY_ORDER_DEPTH)
  ) u_order (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (order_push),
      .data_i (order_in),
      // every read command in flight fits, which the prim checks
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o (),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // read data groups of a piece
  // The groups of a piece arrive in consecutive cycles, so the last group is known a cycle
  // ahead from the group count alone. A piece has at least two groups, so the head entry does
  // not change between that cycle and the last group, and the fill control starts at flops.
  assign last_group = GROUP_W'(burst_cycles(tset_i.ratio) - 1'b1);
  assign last_data  = phy_rddata_valid_i && in_last_q;
  assign order_pop  = last_data || check_wr_head;

  always_comb begin
    group_d = group_q;
    if (phy_rddata_valid_i) begin
      group_d = last_data ? '0 : group_q + 1'b1;
    end
  end

  assign data_last_d = (group_d == last_group) && !order_head.mrr && !order_head.check_rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q     <= '0;
      in_last_q   <= 1'b0;
      data_last_q <= 1'b0;
    end else begin
      group_q     <= group_d;
      in_last_q   <= (group_d == last_group);
      data_last_q <= data_last_d;
    end
  end

  // Copies of the read fill's valid select the return buffer's fill, whose owner reaches every
  // port. Each copy is loaded with the valid of the next cycle and kept apart in synthesis.
  for (genvar k = 0; k < RB_FILL_COPIES; k++) begin : g_fill_select
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fill_select_q[k] <= 1'b0;
      end else begin
        fill_select_q[k] <= ecc_en_i ? data_last_q : data_last_d;
      end
    end
  end

  assign rd_fill_select_o = fill_select_q;

  // Segment placement. A group carries PHY_SEGS, HALF_SEGS or one 64-bit
  // segment, and the last group is never stored.
  always_comb begin
    for (int s = 0; s < NUM_SEGS; s++) begin
      unique case (tset_i.ratio)
        RATIO_16: begin
          seg_lane[s] = phy_rddata_i[(s%PHY_SEGS)*SEG_W+:SEG_W];
          seg_from_phy[s] = (s >= NUM_SEGS - PHY_SEGS);
          seg_load[s] = (group_q == GROUP_W'(s / PHY_SEGS));
        end
        RATIO_8: begin
          seg_lane[s] = phy_rddata_i[(s%HALF_SEGS)*SEG_W+:SEG_W];
          seg_from_phy[s] = (s >= NUM_SEGS - HALF_SEGS);
          seg_load[s] = (group_q == GROUP_W'(s / HALF_SEGS));
        end
        default: begin
          seg_lane[s] = phy_rddata_i[SEG_W-1:0];
          seg_from_phy[s] = (s == NUM_SEGS - 1);
          seg_load[s] = (group_q == GROUP_W'(s));
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_SEGS - 1; s++) begin
      if (phy_rddata_valid_i && !last_data && seg_load[s]) begin
        assembly_q[s] <= seg_lane[s];
      end
    end
  end

  // The piece is complete in the cycle of the last group, combinational from
  // the phy input, to keep the cut-through latency at one cycle.
  always_comb begin
    for (int s = 0; s < NUM_SEGS - 1; s++) begin
      piece[s*SEG_W+:SEG_W] = seg_from_phy[s] ? seg_lane[s] : assembly_q[s];
    end
    piece[(NUM_SEGS-1)*SEG_W+:SEG_W] = seg_lane[NUM_SEGS-1];
  end

  // ecc cache at the fifo head, in issue order
  // A data rd reads its check bytes with its first group, so they are held by the
  // last group. A check wr at the head leaves in one cycle, which the turnaround
  // around it always leaves free of read data.
  assign check_wr_head = !order_empty && order_head.check_wr;
  assign ecc_read_o = phy_rddata_valid_i && (group_q == '0) && order_head.data_rd;
  assign ecc_read_word_o = order_head.addr.col[ECC_WORD_IDX_W-1:0];
  assign ecc_line_o = order_head.line;
  assign ecc_retire_o = last_data && (order_head.data_rd || order_head.check_rd);
  assign ecc_fill_o = last_data && order_head.check_rd;
  assign ecc_fill_data_o = piece;
  assign ecc_update_o = check_wr_head;
  assign ecc_update_group_o = ecc_check_group_of(order_head.addr);
  assign ecc_update_wr_o = check_wr_payload;

  ydm_fifo #(
      .data_t(ecc_wr_t),
      .DEPTH (CHECK_WR_DEPTH)
  ) u_check_wr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (|check_wr_on_slot),
      .data_i (ecc_wr_i),
      .pop_i  (check_wr_head),
      .data_o (check_wr_payload),
      .count_o(check_wr_count),
      // the ready flag keeps the fifo from filling, which the prim checks
      /* verilator lint_off PINCONNECTEMPTY */
      .full_o (),
      .empty_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Two free entries cover a check wr registered into the slots in the cycle
  // that reads the flag and one issued from the slots in that cycle.
  assign ecc_wr_ready_o = 32'(check_wr_count) + 2 <= CHECK_WR_DEPTH;

  // decode, bypassed without a cycle when ecc is off
  ydm_ecc_read_check u_read_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (ecc_en_i),
      .valid_i        (data_last_q),
      .owner_i        (order_head.owner),
      .need_i         (order_head.need),
      .fill_i         (order_head.fill),
      .addr_i         (order_head.addr),
      .data_i         (piece),
      .check_i        (ecc_check_i),
      .valid_o        (rd_fill_valid_o),
      .owner_o        (rd_fill_owner_o),
      .fill_o         (rd_fill_merge_o),
      .data_o         (rd_fill_data_o),
      .error_o        (rd_fill_error_o),
      .bad_o          (rd_fill_poison_o),
      .corrected_o    (ecc_event_o.corrected),
      .uncorrectable_o(ecc_event_o.uncorrectable),
      .log_o          (ecc_event_o.log),
      .log_entry_o    (ecc_event_o.entry)
  );

  // issue events
  assign ecc_event_o.check_rd  = order_push && order_in.check_rd;
  assign ecc_event_o.cache_hit = order_push && order_in.data_rd && ecc_slot_i[cas_slot].hit;
  assign ecc_event_o.check_wr  = order_push && order_in.check_wr;

  // mode register data sits in the low byte of the first group
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrr_valid_q <= 1'b0;
      mrr_data_q  <= '0;
    end else begin
      mrr_valid_q <= last_data && order_head.mrr;
      if (last_data && order_head.mrr) begin
        mrr_data_q <= assembly_q[0][MR_DATA_W-1:0];
      end
    end
  end

  assign mrr_valid_o = mrr_valid_q;
  assign mrr_data_o  = mrr_data_q;

  // write latency line, bit i set means a write issued i + 1 cycles ago
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_line_q <= '0;
    end else begin
      wr_line_q <= {wr_line_q[LINE_LEN-2:0], |wr_on_slot};
    end
  end

  assign wd_start_o = (tset_i.wl == '0) ? (|wr_on_slot) : wr_line_q[tset_i.wl-1'b1];

  // data cycles left of the current write burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_burst_q <= '0;
    end else if (wd_start_o) begin
      wr_burst_q <= last_group;
    end else if (wr_burst_q != '0) begin
      wr_burst_q <= wr_burst_q - 1'b1;
    end
  end

  assign wr_line_live = wr_line_q & ~({LINE_LEN{1'b1}} << tset_i.wl);
  assign wr_in_flight = (|wr_line_live) || (wr_burst_q != '0) || (|wr_on_slot);
  // read data still to come, from the fifo count
  assign rd_expect_o = !order_empty;

  // a line in the decode stage keeps the interface busy, which with ecc off is already
  // implied by the read data group count
  assign idle_o = order_empty && !order_push && (group_q == '0) && !wr_in_flight &&
      !rd_fill_valid_o;

  // update and retraining arbiter
  assign req_any = phy_upd_req_i || phy_retrain_req_i;
  // a refresh due at the postpone limit goes first, and an earlier hold's excess is repaid;
  // in power-down or self-refresh the request waits for the exit, which it asks for
  assign can_hold = !seq_busy_i && (power_i == PWR_ACTIVE) && !refresh_limit_i;
  assign kind_req = retrain_q ? phy_retrain_req_i : phy_upd_req_i;
  assign other_req = retrain_q ? phy_upd_req_i : phy_retrain_req_i;
  assign quiet = timing_idle_i && idle_o && !any_cmd && (!retrain_q || (bank_open_i == '0));

  always_comb begin
    upd_state_d = upd_state_q;
    retrain_d   = retrain_q;
    unique case (upd_state_q)
      UPD_IDLE: begin
        if (req_any && can_hold) begin
          upd_state_d = UPD_HOLD;
          retrain_d   = !phy_upd_req_i;
        end
      end
      UPD_HOLD: begin
        if (!kind_req) begin
          upd_state_d = UPD_IDLE;
        end else if (quiet) begin
          upd_state_d = UPD_ACK;
        end
      end
      UPD_ACK: begin
        if (!kind_req) begin
          if (other_req && can_hold) begin
            upd_state_d = UPD_HOLD;
            retrain_d   = !retrain_q;
          end else begin
            upd_state_d = UPD_IDLE;
          end
        end
      end
      default: upd_state_d = UPD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_state_q <= UPD_IDLE;
      retrain_q   <= 1'b0;
    end else begin
      upd_state_q <= upd_state_d;
      retrain_q   <= retrain_d;
    end
  end

  assign upd_hold_o = (upd_state_q != UPD_IDLE);
  assign upd_prea_o = (upd_state_q == UPD_HOLD) && retrain_q && (bank_open_i != '0) && idle_o;
  assign phy_upd_ack_o = (upd_state_q == UPD_ACK) && !retrain_q && phy_upd_req_i;
  assign phy_retrain_ack_o = (upd_state_q == UPD_ACK) && retrain_q && phy_retrain_req_i;
  assign upd_pending_o = (phy_upd_req_i && !phy_upd_ack_o) ||
      (phy_retrain_req_i && !phy_retrain_ack_o);

  // checks
`ifdef YDM_ASSERT_ON
  logic [LINE_LEN-1:0] rd_line_q;
  logic [$bits(rd_order_t)-1:0] ecc_fields;

  always_comb begin
    rd_order_t fields;
    fields = order_in;
    fields.mrr = 1'b0;
    fields.owner = '0;
    ecc_fields = fields;
  end

  // The PHY may delay read data by a fixed number of cycles, so a piece may start at RL or
  // later. A read leaves the latency line once its RL has passed and is then counted as due.
  logic [LINE_LEN-1:0] rd_line_d;
  logic rd_mature;
  logic rd_start;
  logic rd_started_ok;
  logic [$clog2(PHY_ORDER_DEPTH+1):0] rd_due_q;

  assign rd_line_d = {rd_line_q[LINE_LEN-2:0], |rd_on_slot} & ~({LINE_LEN{1'b1}} << tset_i.rl);
  assign rd_mature = (tset_i.rl == '0) ? (|rd_on_slot) : rd_line_q[tset_i.rl-1'b1];
  assign rd_start = phy_rddata_valid_i && (group_q == '0);
  assign rd_started_ok = rd_mature || (rd_due_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_due_q <= '0;
    end else begin
      rd_due_q <= rd_due_q + (($bits(rd_due_q))'(rd_mature)) - (($bits(rd_due_q))'(rd_start));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_line_q <= '0;
    end else begin
      rd_line_q <= rd_line_d;
    end
  end

  // refresh still in progress, in cycles from this one on
  localparam int unsigned REST_W = $bits(tset_i.t_rfcab);
  logic [REST_W-1:0] refresh_issued;
  logic [REST_W-1:0] refresh_rest;
  logic [REST_W-1:0] refresh_rest_q;

  always_comb begin
    refresh_issued = '0;
    for (int s = 0; s < 2; s++) begin
      logic [REST_W-1:0] length;
      length = '0;
      if (slot_i[s].cmd.valid && (slot_i[s].cmd.cmd == CMD_REFAB)) begin
        length = tset_i.t_rfcab;
      end else if (slot_i[s].cmd.valid && (slot_i[s].cmd.cmd == CMD_REFPB)) begin
        length = tset_i.t_rfcpb;
      end
      if (length > refresh_issued) begin
        refresh_issued = length;
      end
    end
  end

  assign refresh_rest = (refresh_issued > refresh_rest_q) ? refresh_issued : refresh_rest_q;

  // update window
  // The window of a request starts after the cycle in which its hold can start, and a refresh
  // in progress in the window's first cycle, or issued in it, adds the rest of its tRFC. A
  // request that falls before its acknowledge ends the window, and one still pending opens the
  // next.
  localparam int unsigned SPAN_W = WINDOW_W + 2;
  logic upd_req_q;
  logic retrain_req_q;
  logic upd_acked;
  logic upd_wanted;
  logic window_start;
  logic window_end;
  logic window_open_q;
  logic [SPAN_W-1:0] window_age_q;
  logic [SPAN_W-1:0] window_limit_q;

  assign upd_acked = phy_upd_ack_o || phy_retrain_ack_o;
  assign upd_wanted = (phy_upd_req_i && !phy_upd_ack_o) ||
      (phy_retrain_req_i && !phy_retrain_ack_o);
  assign window_start = !window_open_q && upd_wanted && !upd_acked && !seq_busy_i &&
      (power_i == PWR_ACTIVE) && !refresh_limit_i;
  assign window_end = upd_acked || !upd_wanted || (upd_req_q && !phy_upd_req_i) ||
      (retrain_req_q && !phy_retrain_req_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_rest_q <= '0;
      upd_req_q      <= 1'b0;
      retrain_req_q  <= 1'b0;
      window_open_q  <= 1'b0;
      window_age_q   <= '0;
      window_limit_q <= '0;
    end else begin
      refresh_rest_q <= (refresh_rest != '0) ? refresh_rest - 1'b1 : '0;
      upd_req_q      <= phy_upd_req_i;
      retrain_req_q  <= phy_retrain_req_i;
      window_open_q  <= window_start || (window_open_q && !window_end);
      if (window_start) begin
        window_age_q <= SPAN_W'(1);
      end else if (window_open_q && (window_age_q != '1)) begin
        window_age_q <= window_age_q + 1'b1;
      end
      if (window_open_q && (window_age_q == SPAN_W'(1))) begin
        window_limit_q <= SPAN_W'(phy_cfg_i.upd_window) + SPAN_W'(refresh_rest);
      end
    end
  end

  // the active set may change only after a cycle without data in flight
  logic no_data;

  assign no_data = order_empty && !order_push && !wr_in_flight;

  `YDM_ASSERT(one_read_cmd_a, !(&rd_on_slot))
  `YDM_ASSERT(one_write_cmd_a, !(&wr_on_slot))
  `YDM_ASSERT(rddata_expected_a, phy_rddata_valid_i |-> !order_empty)
  `YDM_ASSERT(rddata_consecutive_a, (group_q != '0) |-> phy_rddata_valid_i)
  `YDM_ASSERT(rddata_after_rl_a, rd_start |-> rd_started_ok)
  `YDM_ASSERT(upd_ack_with_req_a, phy_upd_ack_o |-> phy_upd_req_i)
  `YDM_ASSERT(hold_below_limit_a, ((upd_state_q == UPD_HOLD) && ($past(upd_state_q) != UPD_HOLD))
                                   |-> !$past(refresh_limit_i))
  `YDM_ASSERT(retrain_ack_with_req_a, phy_retrain_ack_o |-> phy_retrain_req_i)
  `YDM_ASSERT(quiet_during_ack_a, (phy_upd_ack_o || phy_retrain_ack_o) |-> !any_cmd)
  `YDM_ASSERT(retrain_banks_closed_a, phy_retrain_ack_o |-> (bank_open_i == '0))
  `YDM_ASSERT(upd_window_a, (phy_cfg_i.upd_window != '0) && window_open_q &&
                            (window_age_q > SPAN_W'(1)) |-> (window_age_q <= window_limit_q))
  `YDM_ASSERT(one_cas_order_a, !((|rd_on_slot) && (|check_wr_on_slot)))
  `YDM_ASSERT(check_wr_room_a, (|check_wr_on_slot) |-> 32'(check_wr_count) < CHECK_WR_DEPTH)
  `YDM_ASSERT(check_wr_no_data_a, check_wr_head |-> !phy_rddata_valid_i)
  `YDM_ASSERT(off_no_ecc_a, !ecc_en_i |-> !order_push || (ecc_fields == '0))
  `YDM_ASSERT(ratio_held_a, (group_q != '0) |-> $stable(tset_i.ratio))
  `YDM_ASSERT(set_change_quiet_a, !$stable(tset_i) |-> $past(no_data))
  `YDM_ASSERT(in_last_a, in_last_q == (group_q == last_group))
  `YDM_ASSERT(data_last_a, data_last_q == (in_last_q && !order_head.mrr && !order_head.check_rd))
  `YDM_ASSERT(fill_select_a, fill_select_q == {RB_FILL_COPIES{rd_fill_valid_o}})
  `YDM_ASSERT_KNOWN(rd_fill_valid_known_a, rd_fill_valid_o)
  `YDM_ASSERT_KNOWN(wd_start_known_a, wd_start_o)
`endif

endmodule
