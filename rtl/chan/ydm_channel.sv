`include "ydm_assert.svh"

module ydm_channel
  import ydm_pkg::*;
#(
  parameter int unsigned CHANNEL_INDEX = 0,
  parameter int unsigned NUM_PORTS = 6,
  parameter int unsigned RDQ_DEPTH = 64,
  parameter int unsigned WRQ_DEPTH = 48
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // configuration and control, the address map fields are used by the ports only
  /* verilator lint_off UNUSEDSIGNAL */
  input  ydm_cfg_t                               cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [SEQ_DEPTH-1:0][31:0]        seq_table_i,
  input  logic                                   snapshot_i,
  input  logic                                   counter_clear_i,
  input  logic                                   seq_start_i,
  input  seq_entry_e                             seq_entry_i,
  input  logic      [POINT_W-1:0]                seq_point_i,
  input  logic                                   join_release_i,
  output logic                                   seq_busy_o,
  output logic                                   seq_join_o,
  output logic                                   empty_o,
  output chan_status_t                           status_o,
  output chan_counters_t                         counters_o,
  output ecc_counters_t                          ecc_counters_o,
  output logic                                   ecc_log_o,
  output ecc_log_t                               ecc_log_entry_o,
  output logic                                   ecc_uncorrectable_o,
  output logic                                   ecc_inject_done_o,

  // port streams
  input  logic                                   read_any_i,
  input  logic                                   read_soon_i,
  input  logic      [NUM_PORTS-1:0]              rd_req_valid_i,
  input  rd_piece_t [NUM_PORTS-1:0]              rd_req_i,
  output logic      [NUM_PORTS-1:0]              rd_gnt_o,
  input  logic      [NUM_PORTS-1:0]              wr_req_valid_i,
  input  wr_piece_t [NUM_PORTS-1:0]              wr_req_i,
  output logic      [NUM_PORTS-1:0]              wr_gnt_o,
  input  wr_line_t  [NUM_PORTS-1:0]              wr_line_i,

  // return buffer to ports
  output logic                                   rb_fill_valid_o,
  output rb_owner_t                              rb_fill_o,
  output logic                                   rb_fill_error_o,
  output logic      [PIECE_W-1:0]                rb_fill_data_o,
  input  logic      [NUM_PORTS-1:0]              rb_rd_req_i,
  input  logic      [NUM_PORTS-1:0][RB_IDX_W-1:0] rb_rd_line_i,
  output logic      [NUM_PORTS-1:0]              rb_rd_gnt_o,
  output logic      [NUM_PORTS-1:0]              rb_rd_valid_o,
  output logic      [PIECE_W-1:0]                rb_rd_data_o,
  input  logic      [NUM_PORTS-1:0]              rb_free_i,
  input  logic      [NUM_PORTS-1:0][RB_IDX_W-1:0] rb_free_line_i,

  // phy
  output phy_cmd_t  [1:0]                        phy_cmd_o,
  output logic                                   phy_wrdata_valid_o,
  output logic      [PHY_DATA_W-1:0]             phy_wrdata_o,
  output logic      [PHY_MASK_W-1:0]             phy_wrmask_o,
  input  logic                                   phy_rddata_valid_i,
  input  logic      [PHY_DATA_W-1:0]             phy_rddata_i,
  output logic                                   phy_freq_req_o,
  output logic      [POINT_W-1:0]                phy_freq_point_o,
  output ratio_e                                 phy_freq_ratio_o,
  input  logic                                   phy_freq_ack_i,
  input  logic                                   phy_upd_req_i,
  output logic                                   phy_upd_ack_o,
  input  logic                                   phy_retrain_req_i,
  output logic                                   phy_retrain_ack_o,
  output logic                                   phy_init_start_o,
  input  logic                                   phy_init_done_i
);

  localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH);
  localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH);
  localparam logic [CHAN_W-1:0] CHAN_ID = CHAN_W'(CHANNEL_INDEX);

  // arbiter and insertion
  logic                      intake_block;
  logic                      rdq_ok;
  logic                      wrq_ok;
  logic                      rb_line_ok;
  logic [RB_IDX_W-1:0]       rb_free_line;
  logic [NUM_PORTS-1:0]      rb_quota_ok;
  logic                      rb_alloc;
  logic [PORT_W-1:0]         rb_alloc_port;
  logic                      ins_valid;
  ins_req_t                  ins;
  logic                      reserve_ok;
  logic [RB_IDX_W-1:0]       reserve_line;
  logic                      reserve_alloc;
  logic                      fast_valid;
  dram_addr_t                fast_addr;

  // zero fill at initialization
  logic                      zero_valid;
  dram_addr_t                zero_addr;
  logic                      zero_gnt;
  logic                      zero_s1_q;
  logic                      zero_busy;
  logic                      seq_busy;

  // queue state seen by the scheduler
  logic       [RDQ_DEPTH-1:0]                rd_valid;
  logic       [RDQ_DEPTH-1:0]                rd_ready;
  logic       [RDQ_DEPTH-1:0]                rd_hit;
  logic       [RDQ_DEPTH-1:0]                rd_urgent;
  dram_addr_t [RDQ_DEPTH-1:0]                rd_addr;
  rb_owner_t  [RDQ_DEPTH-1:0]                rd_owner;
  logic       [RDQ_DEPTH-1:0][SEQ_W-1:0]     rd_seq;
  logic       [RDQ_DEPTH-1:0][RDQ_DEPTH-1:0] rd_older;
  logic       [WRQ_DEPTH-1:0]                wr_valid;
  logic       [WRQ_DEPTH-1:0]                wr_ready;
  logic       [WRQ_DEPTH-1:0]                wr_hit;
  logic       [WRQ_DEPTH-1:0]                wr_urgent;
  logic       [WRQ_DEPTH-1:0]                wr_held_on;
  dram_addr_t [WRQ_DEPTH-1:0]                wr_addr;
  logic       [WRQ_DEPTH-1:0][SEQ_W-1:0]     wr_seq;
  logic       [WRQ_DEPTH-1:0][WRQ_DEPTH-1:0] wr_older;
  logic       [WRQ_DEPTH-1:0]                wr_cas_block;
  logic       [WRQ_DEPTH-1:0]                wr_check;
  logic       [WRQ_DEPTH-1:0]                wr_gather;
  logic       [RDQ_W:0]                      rd_count;
  logic       [WRQ_W:0]                      wr_count;

  // scheduler picks and issued slots
  logic                      rd_pick_valid;
  logic [RDQ_W-1:0]          rd_pick_idx;
  logic                      wr_pick_valid;
  logic [WRQ_W-1:0]          wr_pick_idx;
  slot_cmd_t [1:0]           slot;
  logic [NUM_BANKS-1:0]      hit_pending;

  // inline ecc on the read queue
  logic                                     ecc_en;
  logic                                     rd_pick_check;
  ecc_slot_t [1:0]                          ecc_slot;
  ecc_group_t                               ecc_lookup_group;
  logic                                     ecc_lookup_hit;
  logic [ECC_LINE_W-1:0]                    ecc_lookup_line;
  logic                                     ecc_line_free;
  ecc_alloc_t                               ecc_alloc;
  ecc_alloc_t                               ecc_alloc_prev;
  logic                                     ecc_evict;
  logic [ECC_LINE_W-1:0]                    ecc_evict_line;
  logic                                     ecc_keep;
  logic [ECC_LINE_W-1:0]                    ecc_keep_line;
  logic [RDQ_DEPTH-1:0]                     rd_checked;
  logic [RDQ_DEPTH-1:0][ECC_LINE_W-1:0]     rd_ecc_line;
  logic [RDQ_DEPTH-1:0]                     rd_own_check;
  logic [RDQ_DEPTH-1:0][ECC_WORDS-1:0]      rd_need;

  // The enable is a static setting that reaches most of the channel, so the channel keeps its
  // own copy. A single flop in the register block driving every channel and port did not meet
  // the clock in the assembled build.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_en <= 1'b0;
    end else begin
      ecc_en <= cfg_i.map.ecc_en;
    end
  end

  // insertion into the write data buffer
  logic                      ins_s1_valid;
  logic [PORT_W-1:0]         ins_s1_port;
  logic                      wb_we;
  logic                      wb_merge;
  logic [WRQ_W-1:0]          wb_slot;
  wr_line_t                  stage_line;
  logic                      fwd_req_valid;
  logic [WRQ_W-1:0]          fwd_req_slot;
  rb_owner_t                 fwd_req_owner;
  logic [ECC_WORDS-1:0]      fwd_req_need;
  logic                      fwd_req_ready;
  logic                      fwd_done;
  logic [WRQ_W-1:0]          fwd_done_slot;

  // timing engine
  timing_set_t               tset;
  logic [NUM_BANKS-1:0]      act_rdy;
  logic [NUM_BANKS-1:0]      rd_rdy;
  logic [NUM_BANKS-1:0]      wr_rdy;
  logic [NUM_BANKS-1:0]      pre_rdy;
  logic [NUM_BANKS-1:0]      refpb_rdy;
  logic                      prea_rdy;
  logic                      refab_rdy;
  logic                      mr_rdy;
  logic                      power_rdy;
  logic [NUM_BANKS-1:0]      bank_open;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row;
  logic                      timing_idle;
  logic                      data_idle;
  logic                      rd_expect;

  // refresh and sequencer requests
  logic                      maint_req;
  phy_cmd_t                  maint_cmd;
  logic                      maint_urgent;
  logic                      maint_gnt;
  logic [NUM_BANKS-1:0]      bank_block;
  logic                      refresh_act_block;
  logic [7:0]                refresh_debt;
  logic                      mrr_valid;
  logic [MR_DATA_W-1:0]      mrr_data;
  logic                      seq_cmd_req;
  phy_cmd_t                  seq_cmd;
  logic                      seq_cmd_gnt;
  logic                      sched_hold;
  logic                      sched_drain;
  logic                      tset_load;
  logic [POINT_W-1:0]        tset_point;
  power_e                    power;
  logic                      upd_hold;
  logic                      seq_bus_own;
  logic                      seq_init_own;
  logic                      refresh_quiet;
  logic                      refresh_open;
  logic                      pd_wait;
  logic                      refresh_limit;
  logic                      refresh_limit_low;
  chan_status_t              seq_status;
  logic                      maint_due;
  logic                      upd_pending;
  logic                      upd_prea;
  logic                      phy_idle;

  // write data path to the phy interface
  logic                      wd_start;
  logic                      rd_fill_valid;
  rb_owner_t                 rd_fill_owner;
  logic                      rd_fill_merge;
  logic [RB_FILL_COPIES-1:0] rd_fill_select;
  logic [PIECE_W-1:0]        rd_fill_data;
  logic                      rd_fill_error;
  logic [ECC_WORDS-1:0]      rd_fill_poison;
  logic                      fwd_fill_valid;
  rb_owner_t                 fwd_fill_owner;
  logic [PIECE_W-1:0]        fwd_fill_data;
  logic [ECC_WORDS-1:0]      fwd_fill_poison;
  logic                      fwd_fill_ready;

  // merge step of partial writes
  logic                                 merge_hole;
  logic                                 merge_fill_valid;
  rb_owner_t                            merge_fill;
  logic [ECC_WORDS-1:0]                 merge_fill_poison;
  logic                                 merge_line_req;
  logic [RB_IDX_W-1:0]                  merge_line;
  logic                                 merge_line_gnt;
  logic                                 merge_slot_rd_req;
  logic [WRQ_W-1:0]                     merge_slot_rd;
  logic                                 merge_slot_rd_gnt;
  wr_line_t                             merge_slot_data;
  logic                                 merge_slot_wr_req;
  logic [WRQ_W-1:0]                     merge_slot_wr;
  wr_line_t                             merge_slot_line;
  logic                                 merge_slot_wr_gnt;
  logic [WRQ_DEPTH-1:0][ECC_WORDS-1:0]  poison;
  logic                                 merge_check_valid;
  logic [WRQ_W-1:0]                     merge_check_slot;
  logic [ydm_ecc_pkg::ECC_PIECE_CHECK_W-1:0] merge_check;
  logic [ECC_WORDS-1:0]                 merge_check_words;
  logic [ECC_WORDS-1:0]                 merge_check_poison;
  logic                                 merge_done;
  logic [WRQ_W-1:0]                     merge_done_slot;
  logic                                 ins_fill;
  logic [PIECE_BYTES-1:0]               ins_need;
  logic [RDQ_DEPTH-1:0]                 rd_fill;

  // inline ecc write side
  ecc_wr_t                   ecc_wr;
  logic                      ecc_wr_ready;

  logic chan_idle;
  logic req_pending;
  logic rd_pending;
  logic wr_pending;

  always_comb begin
    rd_pending = 1'b0;
    wr_pending = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      rd_pending |= rd_req_valid_i[p] && (rd_req_i[p].chan == CHAN_ID);
      wr_pending |= wr_req_valid_i[p] && (wr_req_i[p].chan == CHAN_ID);
    end
  end

  assign req_pending = rd_pending || wr_pending || zero_busy;

  // A read is seen from its AR handshake (cycle 0) through the split (cycle 1) to the arbiter.
  // In cycle 0 only the handshake of any port is known, because the address map at the top is
  // too slow to feed the refresh hold in the same cycle, so every channel holds then.
  logic read_soon_q;
  logic read_near;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_soon_q <= 1'b0;
    end else begin
      read_soon_q <= read_soon_i;
    end
  end

  assign read_near = read_any_i || read_soon_q || rd_pending;

  // ages stand still while a sequence or a PHY hold stops the command bus
  logic traffic_stop;

  assign traffic_stop = seq_bus_own || sched_hold || upd_hold;

  // no maintenance command may reach the device before it is initialized
  assign refresh_quiet = (seq_bus_own && !refresh_open) || !seq_status.init_done;

  assign chan_idle = (rd_count == '0) && (wr_count == '0) && !ins_valid;

  // queue status, a partial write's fill counts as a read
  logic rdq_empty;
  logic wrq_empty;

  assign rdq_empty = (rd_count == '0) && !(ins_valid && (!ins.is_write || ins_fill));
  assign wrq_empty = (wr_count == '0) && !(ins_valid && ins.is_write);
  assign empty_o = chan_idle && phy_idle;

  // Sequence numbers order the queued entries only while they span less than half their range.
  // A long phy hold stops every issue while forwards and merges still arrive, so arrivals wait
  // while a queued entry is within 64 arrivals of that limit.
  localparam logic [SEQ_W-1:0] SPAN_STOP = SEQ_W'(2 ** (SEQ_W - 1) - 64);

  logic [SEQ_W-1:0] arrivals_q;
  logic [RDQ_DEPTH-1:0] rd_far;
  logic [WRQ_DEPTH-1:0] wr_far;
  logic span_stop_q;

  for (genvar read = 0; read < RDQ_DEPTH; read++) begin : g_rd_far
    assign rd_far[read] = rd_valid[read] && ((arrivals_q - rd_seq[read]) >= SPAN_STOP);
  end

  for (genvar write = 0; write < WRQ_DEPTH; write++) begin : g_wr_far
    assign wr_far[write] = wr_valid[write] && ((arrivals_q - wr_seq[write]) >= SPAN_STOP);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrivals_q  <= '0;
      span_stop_q <= 1'b0;
    end else begin
      arrivals_q  <= arrivals_q + SEQ_W'(ins_valid) + SEQ_W'(ins_valid && ins_fill);
      span_stop_q <= (|rd_far) || (|wr_far);
    end
  end

  ydm_port_arb #(
    .NUM_PORTS(NUM_PORTS),
    .CHANNEL_INDEX(CHANNEL_INDEX)
  ) u_port_arb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .port_cfg_i     (cfg_i.port),
    .rd_req_valid_i (rd_req_valid_i),
    .rd_req_i       (rd_req_i),
    .rd_gnt_o       (rd_gnt_o),
    .wr_req_valid_i (wr_req_valid_i),
    .wr_req_i       (wr_req_i),
    .wr_gnt_o       (wr_gnt_o),
    .ecc_en_i       (ecc_en),
    .zero_valid_i   (zero_valid && !span_stop_q),
    .zero_addr_i    (zero_addr),
    .zero_gnt_o     (zero_gnt),
    .intake_block_i (intake_block || span_stop_q || zero_busy || merge_hole),
    .rdq_ok_i       (rdq_ok),
    .wrq_ok_i       (wrq_ok),
    .rb_line_ok_i   (rb_line_ok),
    .rb_free_line_i (rb_free_line),
    .rb_quota_ok_i  (rb_quota_ok),
    .rb_alloc_o     (rb_alloc),
    .rb_alloc_port_o(rb_alloc_port),
    .reserve_ok_i   (reserve_ok),
    .reserve_line_i (reserve_line),
    .reserve_alloc_o(reserve_alloc),
    .ins_valid_o    (ins_valid),
    .ins_o          (ins),
    .ins_fill_o     (ins_fill),
    .ins_need_o     (ins_need),
    .fast_valid_o   (fast_valid),
    .fast_addr_o    (fast_addr)
  );

  ydm_txq #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_txq (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .age_stop_i     (traffic_stop),
    .ecc_en_i       (ecc_en),
    .ecc_wr_ready_i (ecc_wr_ready),
    .sched_cfg_i    (cfg_i.sched),
    .ins_valid_i    (ins_valid),
    .ins_i          (ins),
    .ins_fill_i     (ins_fill),
    .ins_need_i     (ins_need),
    .rdq_ok_o       (rdq_ok),
    .wrq_ok_o       (wrq_ok),
    .bank_open_i    (bank_open),
    .bank_row_i     (bank_row),
    .slot_i         (slot),
    .rd_pick_valid_i(rd_pick_valid),
    .rd_pick_idx_i  (rd_pick_idx),
    .rd_pick_check_i(rd_pick_check),
    .wr_pick_valid_i(wr_pick_valid),
    .wr_pick_idx_i  (wr_pick_idx),
    .rd_valid_o     (rd_valid),
    .rd_ready_o     (rd_ready),
    .rd_hit_o       (rd_hit),
    .rd_urgent_o    (rd_urgent),
    .rd_addr_o      (rd_addr),
    .rd_owner_o     (rd_owner),
    .rd_seq_o       (rd_seq),
    .rd_older_o     (rd_older),
    .wr_valid_o     (wr_valid),
    .wr_ready_o     (wr_ready),
    .wr_hit_o       (wr_hit),
    .wr_urgent_o    (wr_urgent),
    .wr_held_on_o   (wr_held_on),
    .wr_addr_o      (wr_addr),
    .wr_seq_o       (wr_seq),
    .wr_older_o     (wr_older),
    .wr_cas_block_o (wr_cas_block),
    .wr_check_o     (wr_check),
    .wr_gather_o    (wr_gather),
    .rd_count_o     (rd_count),
    .wr_count_o     (wr_count),
    .ins_s1_valid_o (ins_s1_valid),
    .ins_s1_port_o  (ins_s1_port),
    .wb_we_o        (wb_we),
    .wb_merge_o     (wb_merge),
    .wb_slot_o      (wb_slot),
    .fwd_req_valid_o(fwd_req_valid),
    .fwd_req_slot_o (fwd_req_slot),
    .fwd_req_owner_o(fwd_req_owner),
    .fwd_req_need_o (fwd_req_need),
    .fwd_req_ready_i(fwd_req_ready),
    .fwd_done_i     (fwd_done),
    .fwd_done_slot_i(fwd_done_slot),
    .fill_done_i    (merge_done),
    .fill_done_slot_i(merge_done_slot),
    .rd_fill_o      (rd_fill),
    .ecc_group_o    (ecc_lookup_group),
    .ecc_hit_i      (ecc_lookup_hit),
    .ecc_line_i     (ecc_lookup_line),
    .ecc_free_i     (ecc_line_free),
    .ecc_alloc_i    (ecc_alloc),
    .ecc_prev_i     (ecc_alloc_prev),
    .ecc_evict_i    (ecc_evict),
    .ecc_victim_i   (ecc_evict_line),
    .rd_checked_o   (rd_checked),
    .rd_ecc_line_o  (rd_ecc_line),
    .rd_own_check_o (rd_own_check),
    .rd_need_o      (rd_need),
    .ecc_keep_o     (ecc_keep),
    .ecc_keep_line_o(ecc_keep_line)
  );

  ydm_sched #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_sched (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .sched_cfg_i    (cfg_i.sched),
    .tset_i         (tset),
    .rd_valid_i     (rd_valid),
    .rd_ready_i     (rd_ready),
    .rd_hit_i       (rd_hit),
    .rd_urgent_i    (rd_urgent),
    .rd_addr_i      (rd_addr),
    .rd_owner_i     (rd_owner),
    .rd_seq_i       (rd_seq),
    .rd_older_i     (rd_older),
    .ecc_en_i       (ecc_en),
    .rd_checked_i   (rd_checked),
    .rd_ecc_line_i  (rd_ecc_line),
    .rd_own_check_i (rd_own_check),
    .rd_need_i      (rd_need),
    .rd_fill_i      (rd_fill),
    .wr_valid_i     (wr_valid),
    .wr_ready_i     (wr_ready),
    .wr_hit_i       (wr_hit),
    .wr_urgent_i    (wr_urgent),
    .wr_held_on_i   (wr_held_on),
    .wr_addr_i      (wr_addr),
    .wr_seq_i       (wr_seq),
    .wr_older_i     (wr_older),
    .wr_cas_block_i (wr_cas_block),
    .wr_check_i     (wr_check),
    .rd_count_i     (rd_count),
    .wr_count_i     (wr_count),
    .fast_valid_i   (fast_valid),
    .fast_addr_i    (fast_addr),
    .act_rdy_i      (act_rdy & {NUM_BANKS{!refresh_act_block}}),
    .rd_rdy_i       (rd_rdy),
    .wr_rdy_i       (wr_rdy),
    .pre_rdy_i      (pre_rdy),
    .refpb_rdy_i    (refpb_rdy),
    .prea_rdy_i     (prea_rdy),
    .refab_rdy_i    (refab_rdy),
    .mr_rdy_i       (mr_rdy),
    .power_rdy_i    (power_rdy),
    .bank_open_i    (bank_open),
    .bank_block_i   (bank_block),
    .maint_req_i    (maint_req),
    .maint_cmd_i    (maint_cmd),
    .maint_urgent_i (maint_urgent),
    .maint_gnt_o    (maint_gnt),
    .seq_cmd_req_i  (seq_cmd_req),
    .seq_cmd_i      (seq_cmd),
    .seq_cmd_gnt_o  (seq_cmd_gnt),
    .hold_i         (sched_hold),
    .drain_i        (sched_drain),
    .upd_hold_i     (upd_hold),
    .upd_prea_i     (upd_prea),
    .stop_i         (traffic_stop),
    .pre_hold_i     (seq_init_own),
    .refresh_debt_i (refresh_debt),
    .refresh_cfg_i  (cfg_i.refresh),
    .rd_pick_valid_o(rd_pick_valid),
    .rd_pick_idx_o  (rd_pick_idx),
    .rd_pick_check_o(rd_pick_check),
    .wr_pick_valid_o(wr_pick_valid),
    .wr_pick_idx_o  (wr_pick_idx),
    .slot_o         (slot),
    .ecc_slot_o     (ecc_slot),
    .hit_pending_o  (hit_pending)
  );

  ydm_timing u_timing (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .tset_prog_i (cfg_i.tset),
    .tset_load_i (tset_load),
    .tset_point_i(tset_point),
    .tset_o      (tset),
    .slot_i      (slot),
    .power_i     (power),
    .seq_busy_i  (seq_bus_own),
    .upd_hold_i  (upd_hold),
    .init_i      (phy_init_start_o),
    .rd_expect_i (rd_expect),
    .act_rdy_o   (act_rdy),
    .rd_rdy_o    (rd_rdy),
    .wr_rdy_o    (wr_rdy),
    .pre_rdy_o   (pre_rdy),
    .refpb_rdy_o (refpb_rdy),
    .prea_rdy_o  (prea_rdy),
    .refab_rdy_o (refab_rdy),
    .mr_rdy_o    (mr_rdy),
    .power_rdy_o (power_rdy),
    .bank_open_o (bank_open),
    .bank_row_o  (bank_row),
    .data_idle_o (data_idle),
    .idle_o      (timing_idle)
  );

  ydm_refresh u_refresh (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .refresh_cfg_i (cfg_i.refresh),
    .seq_table_i   (seq_table_i),
    .tset_i        (tset),
    .slot_i        (slot),
    .hit_pending_i (hit_pending),
    .bank_open_i   (bank_open),
    .chan_idle_i   (chan_idle),
    .read_near_i   (read_near),
    .init_done_i   (seq_status.init_done),
    .power_i       (power),
    .seq_busy_i    (refresh_quiet),
    .pd_wait_i     (pd_wait),
    .due_only_i    (refresh_open),
    .mrr_valid_i   (mrr_valid),
    .mrr_data_i    (mrr_data),
    .maint_req_o   (maint_req),
    .maint_cmd_o   (maint_cmd),
    .maint_urgent_o(maint_urgent),
    .maint_gnt_i   (maint_gnt),
    .bank_block_o  (bank_block),
    .act_block_o   (refresh_act_block),
    .debt_o        (refresh_debt),
    .limit_o       (refresh_limit),
    .limit_low_o   (refresh_limit_low),
    .maint_due_o   (maint_due)
  );

  ydm_seq #(
    .CHANNEL_INDEX(CHANNEL_INDEX)
  ) u_seq (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .seq_table_i     (seq_table_i),
    .seq_entry_pc_i  (cfg_i.seq_entry),
    .power_cfg_i     (cfg_i.power),
    .refresh_cfg_i   (cfg_i.refresh),
    .tset_i          (tset),
    .start_i         (seq_start_i),
    .entry_i         (seq_entry_i),
    .point_i         (seq_point_i),
    .join_release_i  (join_release_i),
    .busy_o          (seq_busy),
    .bus_own_o       (seq_bus_own),
    .init_own_o      (seq_init_own),
    .join_o          (seq_join_o),
    .refresh_open_o  (refresh_open),
    .chan_idle_i     (chan_idle),
    .req_pending_i   (req_pending),
    .refresh_debt_i  (refresh_debt),
    .maint_req_i     (maint_req),
    .maint_due_i     (maint_due),
    .refresh_limit_i (refresh_limit),
    .upd_pending_i   (upd_pending),
    .upd_hold_i      (upd_hold),
    .timing_idle_i   (timing_idle),
    .data_idle_i     (data_idle),
    .pd_wait_o       (pd_wait),
    .cmd_req_o       (seq_cmd_req),
    .cmd_o           (seq_cmd),
    .cmd_gnt_i       (seq_cmd_gnt),
    .intake_block_o  (intake_block),
    .sched_hold_o    (sched_hold),
    .sched_drain_o   (sched_drain),
    .tset_load_o     (tset_load),
    .tset_point_o    (tset_point),
    .power_o         (power),
    .phy_freq_req_o  (phy_freq_req_o),
    .phy_freq_point_o(phy_freq_point_o),
    .phy_freq_ratio_o(phy_freq_ratio_o),
    .phy_freq_ack_i  (phy_freq_ack_i),
    .phy_init_start_o(phy_init_start_o),
    .phy_init_done_i (phy_init_done_i),
    .status_o        (seq_status)
  );

  // The zero fill belongs to initialization, so the coordinator sees the channel busy and
  // INIT_DONE stays low until the fill's last check WR has issued. Refresh runs meanwhile.
  ydm_ecc_zero u_ecc_zero (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (ecc_en),
    .init_rows_i (cfg_i.ecc.init_rows),
    .init_start_i(seq_start_i && (seq_entry_i == SEQ_INIT)),
    .seq_busy_i  (seq_busy),
    .wr_empty_i  (wr_count == '0),
    .req_valid_o (zero_valid),
    .req_addr_o  (zero_addr),
    .req_gnt_i   (zero_gnt),
    .busy_o      (zero_busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_s1_q <= 1'b0;
    end else begin
      zero_s1_q <= zero_gnt;
    end
  end

  assign seq_busy_o = seq_busy || zero_busy;

  always_comb begin
    status_o = seq_status;
    status_o.init_done = seq_status.init_done && !zero_busy;
    status_o.ref_limit_low = refresh_limit_low;
    status_o.rdq_empty = rdq_empty;
    status_o.wrq_empty = wrq_empty;
  end

  // inline ecc read side
  ecc_slot_t [1:0]           ecc_slot_phy;
  logic                      ecc_retire;
  logic                      ecc_fill;
  logic [PIECE_W-1:0]        ecc_fill_data;
  logic                      ecc_update;
  ecc_group_t                ecc_update_group;
  ecc_wr_t                   ecc_update_wr;
  logic                      ecc_read;
  logic [ECC_LINE_W-1:0]     ecc_line;
  logic [ECC_WORD_IDX_W-1:0] ecc_read_word;
  logic [ECC_WORD_W-1:0]     ecc_check;
  ecc_event_t                ecc_event;


  ydm_ecc_read u_ecc_read (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (ecc_en),
    .flush_i       (seq_start_i && (seq_entry_i == SEQ_INIT)),
    .lookup_group_i(ecc_lookup_group),
    .slot_i        (slot),
    .ecc_slot_i    (ecc_slot),
    .ecc_slot_o    (ecc_slot_phy),
    .retire_i      (ecc_retire),
    .fill_i        (ecc_fill),
    .fill_data_i   (ecc_fill_data),
    .update_i      (ecc_update),
    .update_group_i(ecc_update_group),
    .update_wr_i   (ecc_update_wr),
    .read_i        (ecc_read),
    .line_i        (ecc_line),
    .read_word_i   (ecc_read_word),
    .check_o       (ecc_check),
    .lookup_hit_o  (ecc_lookup_hit),
    .lookup_line_o (ecc_lookup_line),
    .alloc_ready_o (ecc_line_free),
    .alloc_o       (ecc_alloc),
    .alloc_prev_o  (ecc_alloc_prev),
    .evict_o       (ecc_evict),
    .evict_line_o  (ecc_evict_line),
    .keep_i        (ecc_keep),
    .keep_line_i   (ecc_keep_line)
  );

  ydm_phy_if u_phy_if (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .phy_cfg_i         (cfg_i.phy),
    .tset_i            (tset),
    .slot_i            (slot),
    .ecc_en_i          (ecc_en),
    .ecc_slot_i        (ecc_slot_phy),
    .ecc_wr_i          (ecc_wr),
    .ecc_wr_ready_o    (ecc_wr_ready),
    .phy_cmd_o         (phy_cmd_o),
    .wd_start_o        (wd_start),
    .phy_rddata_valid_i(phy_rddata_valid_i),
    .phy_rddata_i      (phy_rddata_i),
    .rd_fill_valid_o   (rd_fill_valid),
    .rd_fill_owner_o   (rd_fill_owner),
    .rd_fill_merge_o   (rd_fill_merge),
    .rd_fill_select_o  (rd_fill_select),
    .rd_fill_data_o    (rd_fill_data),
    .rd_fill_error_o   (rd_fill_error),
    .rd_fill_poison_o  (rd_fill_poison),
    .ecc_retire_o      (ecc_retire),
    .ecc_fill_o        (ecc_fill),
    .ecc_fill_data_o   (ecc_fill_data),
    .ecc_update_o      (ecc_update),
    .ecc_update_group_o(ecc_update_group),
    .ecc_update_wr_o   (ecc_update_wr),
    .ecc_read_o        (ecc_read),
    .ecc_line_o        (ecc_line),
    .ecc_read_word_o   (ecc_read_word),
    .ecc_check_i       (ecc_check),
    .ecc_event_o       (ecc_event),
    .mrr_valid_o       (mrr_valid),
    .mrr_data_o        (mrr_data),
    .seq_busy_i        (seq_busy),
    .power_i           (power),
    .bank_open_i       (bank_open),
    .timing_idle_i     (timing_idle),
    .refresh_limit_i   (refresh_limit),
    .phy_upd_req_i     (phy_upd_req_i),
    .phy_upd_ack_o     (phy_upd_ack_o),
    .phy_retrain_req_i (phy_retrain_req_i),
    .phy_retrain_ack_o (phy_retrain_ack_o),
    .upd_hold_o        (upd_hold),
    .upd_pending_o     (upd_pending),
    .upd_prea_o        (upd_prea),
    .rd_expect_o       (rd_expect),
    .idle_o            (phy_idle)
  );

  ydm_rdret #(
    .NUM_PORTS(NUM_PORTS)
  ) u_rdret (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .port_cfg_i      (cfg_i.port),
    .ecc_en_i        (ecc_en),
    .fill_lines_i    (cfg_i.ecc.fill_lines),
    .rb_alloc_i      (rb_alloc),
    .rb_alloc_port_i (rb_alloc_port),
    .rb_line_ok_o    (rb_line_ok),
    .rb_free_line_o  (rb_free_line),
    .rb_quota_ok_o   (rb_quota_ok),
    .reserve_alloc_i (reserve_alloc),
    .reserve_ok_o    (reserve_ok),
    .reserve_line_o  (reserve_line),
    .rd_fill_valid_i (rd_fill_valid),
    .rd_fill_owner_i (rd_fill_owner),
    .rd_fill_merge_i (rd_fill_merge),
    .rd_fill_select_i(rd_fill_select),
    .rd_fill_data_i  (rd_fill_data),
    .rd_fill_error_i (rd_fill_error),
    .rd_fill_poison_i(rd_fill_poison),
    .fwd_fill_valid_i(fwd_fill_valid),
    .fwd_fill_owner_i(fwd_fill_owner),
    .fwd_fill_data_i (fwd_fill_data),
    .fwd_fill_poison_i(fwd_fill_poison),
    .fwd_fill_ready_o(fwd_fill_ready),
    .fill_valid_o    (rb_fill_valid_o),
    .fill_o          (rb_fill_o),
    .fill_data_o     (rb_fill_data_o),
    .fill_error_o    (rb_fill_error_o),
    .merge_fill_valid_o (merge_fill_valid),
    .merge_fill_o       (merge_fill),
    .merge_fill_poison_o(merge_fill_poison),
    .merge_rd_req_i  (merge_line_req),
    .merge_rd_line_i (merge_line),
    .merge_rd_gnt_o  (merge_line_gnt),
    .rd_req_i        (rb_rd_req_i),
    .rd_line_i       (rb_rd_line_i),
    .rd_gnt_o        (rb_rd_gnt_o),
    .rd_valid_o      (rb_rd_valid_o),
    .rd_data_o       (rb_rd_data_o),
    .free_i          (rb_free_i),
    .free_line_i     (rb_free_line_i)
  );

  ydm_wrdata #(
    .NUM_PORTS(NUM_PORTS),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_wrdata (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .tset_i            (tset),
    .wr_line_i         (wr_line_i),
    .ins_s1_valid_i    (ins_s1_valid),
    .ins_s1_port_i     (ins_s1_port),
    .ins_s1_zero_i     (zero_s1_q),
    .wb_we_i           (wb_we),
    .wb_slot_i         (wb_slot),
    .slot_i            (slot),
    .ecc_en_i          (ecc_en),
    .ecc_slot_i        (ecc_slot),
    .ecc_wr_i          (ecc_wr),
    .stage_line_o      (stage_line),
    .wd_start_i        (wd_start),
    .phy_wrdata_valid_o(phy_wrdata_valid_o),
    .phy_wrdata_o      (phy_wrdata_o),
    .phy_wrmask_o      (phy_wrmask_o),
    .fwd_req_valid_i   (fwd_req_valid),
    .fwd_req_slot_i    (fwd_req_slot),
    .fwd_req_owner_i   (fwd_req_owner),
    .fwd_req_need_i    (fwd_req_need),
    .fwd_req_ready_o   (fwd_req_ready),
    .fwd_done_o        (fwd_done),
    .fwd_done_slot_o   (fwd_done_slot),
    .fwd_fill_valid_o  (fwd_fill_valid),
    .fwd_fill_owner_o  (fwd_fill_owner),
    .fwd_fill_data_o   (fwd_fill_data),
    .fwd_fill_poison_o (fwd_fill_poison),
    .fwd_fill_ready_i  (fwd_fill_ready),
    .poison_i          (poison),
    .merge_rd_req_i    (merge_slot_rd_req),
    .merge_rd_slot_i   (merge_slot_rd),
    .merge_rd_gnt_o    (merge_slot_rd_gnt),
    .merge_rd_data_o   (merge_slot_data),
    .merge_wr_req_i    (merge_slot_wr_req),
    .merge_wr_slot_i   (merge_slot_wr),
    .merge_wr_line_i   (merge_slot_line),
    .merge_wr_gnt_o    (merge_slot_wr_gnt)
  );

  ydm_ecc_merge #(
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_ecc_merge (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (ecc_en),
    .fill_valid_i  (merge_fill_valid),
    .fill_i        (merge_fill),
    .fill_poison_i (merge_fill_poison),
    .line_rd_req_o (merge_line_req),
    .line_rd_line_o(merge_line),
    .line_rd_gnt_i (merge_line_gnt),
    .line_rd_data_i(rb_rd_data_o),
    .slot_rd_req_o (merge_slot_rd_req),
    .slot_rd_slot_o(merge_slot_rd),
    .slot_rd_gnt_i (merge_slot_rd_gnt),
    .slot_rd_data_i(merge_slot_data),
    .slot_wr_req_o (merge_slot_wr_req),
    .slot_wr_slot_o(merge_slot_wr),
    .slot_wr_line_o(merge_slot_line),
    .slot_wr_gnt_i (merge_slot_wr_gnt),
    .hole_o        (merge_hole),
    .wb_we_i       (wb_we),
    .wb_slot_i     (wb_slot),
    .check_valid_o (merge_check_valid),
    .check_slot_o  (merge_check_slot),
    .check_o       (merge_check),
    .check_words_o (merge_check_words),
    .check_poison_o(merge_check_poison),
    .done_o        (merge_done),
    .done_slot_o   (merge_done_slot),
    .poison_o      (poison)
  );

  ydm_counters #(
    .RDQ_DEPTH(RDQ_DEPTH),
    .WRQ_DEPTH(WRQ_DEPTH)
  ) u_counters (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .snapshot_i     (snapshot_i),
    .clear_i        (counter_clear_i),
    .slot_i         (slot),
    .tset_i         (tset),
    .rd_count_i     (rd_count),
    .wr_count_i     (wr_count),
    .refresh_debt_i (refresh_debt),
    .upd_ack_i      (phy_upd_ack_o || phy_retrain_ack_o),
    .counters_o     (counters_o)
  );

  // check bytes of the queued writes and the check wr payload
  // The zero fill runs before init_done rises, so its check wrs never take the injection.
  ydm_ecc_wcheck #(
    .CHANNEL_INDEX(CHANNEL_INDEX),
    .WRQ_DEPTH    (WRQ_DEPTH)
  ) u_ecc_wcheck (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enable_i      (ecc_en),
    .inject_i      (cfg_i.ecc.inject),
    .inject_allow_i(status_o.init_done),
    .inject_done_o (ecc_inject_done_o),
    .wb_we_i       (wb_we),
    .wb_merge_i    (wb_merge),
    .wb_slot_i     (wb_slot),
    .stage_line_i  (stage_line),
    .poison_set_i  (merge_check_valid && (merge_check_poison != '0)),
    .poison_slot_i (merge_check_slot),
    .poison_words_i(merge_check_poison),
    .merge_valid_i (merge_check_valid),
    .merge_slot_i  (merge_check_slot),
    .merge_words_i (merge_check_words),
    .merge_check_i (merge_check),
    .slot_i        (slot),
    .ecc_slot_i    (ecc_slot),
    .gather_i      (wr_gather),
    .addr_i        (wr_addr),
    .ecc_wr_o      (ecc_wr)
  );

  ydm_ecc_counters u_ecc_counters (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .snapshot_i(snapshot_i),
    .clear_i   (counter_clear_i),
    .event_i   (ecc_event),
    .counters_o(ecc_counters_o)
  );

  assign ecc_log_o           = ecc_event.log;
  assign ecc_log_entry_o     = ecc_event.entry;
  assign ecc_uncorrectable_o = ecc_event.uncorrectable != '0;

  // checks
`ifdef YDM_ASSERT_ON
  // A read has its check bytes exactly when its group holds a cache line, and then it names
  // that line. No check rd is therefore issued for a group that holds a line.
  logic [RDQ_DEPTH-1:0] ecc_line_wrong;

  always_comb begin
    for (int read = 0; read < RDQ_DEPTH; read++) begin
      logic held;
      logic [ECC_LINE_W-1:0] held_line;
      held = 1'b0;
      held_line = '0;
      for (int line = 0; line < ECC_LINES; line++) begin
        if (u_ecc_read.u_cache.valid_q[line]
            && (u_ecc_read.u_cache.tag_q[line] == ecc_group_of(rd_addr[read]))) begin
          held = 1'b1;
          held_line = ECC_LINE_W'(line);
        end
      end
      ecc_line_wrong[read] = rd_valid[read] && ((rd_checked[read] != held)
          || (held && (rd_ecc_line[read] != held_line)));
    end
  end
`endif

  // The zero fill's grants do not stop for the merge step's hole, which is safe only because
  // no fill is merged before initialization ends.
  `YDM_ASSERT(merge_zero_apart_a, !(merge_hole && zero_gnt))
  `YDM_ASSERT(ecc_line_held_a, !ecc_en || (ecc_line_wrong == '0))
  `YDM_ASSERT(check_rd_unheld_a,
              !(u_ecc_read.u_cache.check_rd_i && u_ecc_read.u_cache.check_held))

endmodule
