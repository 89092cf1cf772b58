module ydm_txq_fv
  import ydm_pkg::*;
#(
    parameter int unsigned TASK = 0,
    parameter int unsigned WAIT_BOUND = 32,
    parameter int unsigned WAIT_AGE_CAP = 4,
    parameter int unsigned DRAIN_BOUND = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input sched_cfg_t sched_cfg_i,
    input logic ins_valid_i,
    input ins_req_t ins_i,
    input logic ins_data_i,
    input logic [NUM_BANKS-1:0] bank_open_i,
    input logic [NUM_BANKS-1:0][ROW_W-1:0] bank_row_i,
    input slot_cmd_t [1:0] slot_i,
    input logic rd_pick_valid_i,
    input logic [1:0] rd_pick_idx_i,
    input logic wr_pick_valid_i,
    input logic [1:0] wr_pick_idx_i,
    input logic fwd_req_ready_i,
    input logic fwd_done_i,
    input logic [2:0] watch_code_i,
    input logic [PIECE_OFS_W-1:0] watch_byte_i,
    input logic memory_init_i,
    input logic quiet_i
);

  localparam int unsigned TASK_ORDER = 0;
  localparam int unsigned TASK_DATA = 1;
  localparam int unsigned TASK_WAIT = 2;
  localparam int unsigned TASK_STAGE = 3;
  localparam int unsigned TASK_DRAIN = 4;
  localparam int unsigned TASK_DEPEND = 5;
  localparam int unsigned TASK_BUG = 6;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned IDX_W = 2;
  localparam int unsigned CODE_W = 3;
  localparam int unsigned DATA_W = 1;
  localparam int unsigned FWD_DEPTH = 2;
  localparam int unsigned WAIT_W = $clog2(WAIT_BOUND + 1) + 1;

  // Three address bits in two banks: column bit 0, bank bit 0 and row bit 0.
  function automatic dram_addr_t addr_of(logic [CODE_W-1:0] code);
    dram_addr_t addr;
    addr = '0;
    addr.col[0] = code[0];
    addr.ba[0] = code[1];
    addr.row[0] = code[2];
    return addr;
  endfunction

  function automatic logic [CODE_W-1:0] code_of(dram_addr_t addr);
    return {addr.row[0], addr.ba[0], addr.col[0]};
  endfunction

  // design
  logic rdq_ok;
  logic wrq_ok;
  logic [DEPTH-1:0] rd_valid;
  logic [DEPTH-1:0] rd_ready;
  logic [DEPTH-1:0] rd_hit;
  logic [DEPTH-1:0] rd_urgent;
  dram_addr_t [DEPTH-1:0] rd_addr;
  rb_owner_t [DEPTH-1:0] rd_owner;
  logic [DEPTH-1:0][SEQ_W-1:0] rd_seq;
  logic [DEPTH-1:0][DEPTH-1:0] rd_older;
  logic [DEPTH-1:0] wr_valid;
  logic [DEPTH-1:0] wr_ready;
  logic [DEPTH-1:0] wr_hit;
  logic [DEPTH-1:0] wr_urgent;
  dram_addr_t [DEPTH-1:0] wr_addr;
  logic [DEPTH-1:0][SEQ_W-1:0] wr_seq;
  logic [DEPTH-1:0][DEPTH-1:0] wr_older;
  logic [DEPTH-1:0] wr_cas_block;
  logic [IDX_W:0] rd_count;
  logic [IDX_W:0] wr_count;
  logic ins_s1_valid;
  logic [PORT_W-1:0] ins_s1_port;
  logic wb_we;
  logic [IDX_W-1:0] wb_slot;
  logic fwd_req_valid;
  logic [IDX_W-1:0] fwd_req_slot;
  rb_owner_t fwd_req_owner;
  logic [IDX_W-1:0] fwd_done_slot;

  ydm_txq #(
      .RDQ_DEPTH(DEPTH),
      .WRQ_DEPTH(DEPTH)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .age_stop_i     (1'b0),
      .ecc_en_i       (1'b0),
      .ecc_wr_ready_i (1'b1),
      .sched_cfg_i    (sched_cfg_i),
      .ins_valid_i    (ins_valid_i),
      .ins_i          (ins_i),
      .ins_fill_i     (1'b0),
      .ins_need_i     (ins_i.mask),
      .rdq_ok_o       (rdq_ok),
      .wrq_ok_o       (wrq_ok),
      .bank_open_i    (bank_open_i),
      .bank_row_i     (bank_row_i),
      .slot_i         (slot_i),
      .rd_pick_valid_i(rd_pick_valid_i),
      .rd_pick_idx_i  (rd_pick_idx_i),
      .rd_pick_check_i(1'b0),
      .wr_pick_valid_i(wr_pick_valid_i),
      .wr_pick_idx_i  (wr_pick_idx_i),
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
      .wr_held_on_o   (),
      .wr_addr_o      (wr_addr),
      .wr_seq_o       (wr_seq),
      .wr_older_o     (wr_older),
      .wr_cas_block_o (wr_cas_block),
      .wr_check_o     (),
      .wr_gather_o    (),
      .rd_count_o     (rd_count),
      .wr_count_o     (wr_count),
      .ins_s1_valid_o (ins_s1_valid),
      .ins_s1_port_o  (ins_s1_port),
      .wb_we_o        (wb_we),
      .wb_merge_o     (),
      .wb_slot_o      (wb_slot),
      .fwd_req_valid_o(fwd_req_valid),
      .fwd_req_slot_o (fwd_req_slot),
      .fwd_req_owner_o(fwd_req_owner),
      .fwd_req_need_o (),
      .fwd_req_ready_i(fwd_req_ready_i),
      .fwd_done_i     (fwd_done_i),
      .fwd_done_slot_i(fwd_done_slot),
      .fill_done_i    (1'b0),
      .fill_done_slot_i('0),
      .rd_fill_o      (),
      .ecc_group_o    (),
      .ecc_hit_i      (1'b0),
      .ecc_line_i     ('0),
      .ecc_free_i     (1'b0),
      .ecc_alloc_i    ('0),
      .ecc_prev_i     ('0),
      .ecc_evict_i    (1'b0),
      .ecc_victim_i   ('0),
      .rd_checked_o   (),
      .rd_ecc_line_o  (),
      .rd_own_check_o (),
      .rd_need_o      (),
      .ecc_keep_o     (),
      .ecc_keep_line_o()
  );

  // decisions of insertion stage 2, read for bookkeeping only
  logic rd_alloc;
  logic [IDX_W-1:0] rd_alloc_idx;
  logic wr_alloc;
  logic [IDX_W-1:0] wr_alloc_idx;
  logic wr_merge;
  logic [IDX_W-1:0] latest_idx;
  logic [DEPTH-1:0] wr_latest;
  logic [DEPTH-1:0] wr_pinned;
  logic [DEPTH-1:0][DEPTH-1:0] wr_war;
  logic [DEPTH-1:0][DEPTH-1:0] wr_waw;
  logic [DEPTH-1:0] rd_hold;
  logic [DEPTH-1:0][IDX_W-1:0] rd_hold_idx;

  assign rd_alloc = u_dut.rd_alloc;
  assign rd_alloc_idx = u_dut.rd_alloc_idx;
  assign wr_alloc = u_dut.wr_alloc;
  assign wr_alloc_idx = u_dut.wr_alloc_idx;
  assign wr_merge = u_dut.wr_merge;
  assign latest_idx = u_dut.latest_idx;
  assign wr_latest = u_dut.wr_latest;
  assign wr_pinned = u_dut.wr_pinned;
  assign wr_war = u_dut.wr_war;
  assign wr_waw = u_dut.wr_waw;
  assign rd_hold = u_dut.rd_hold;
  assign rd_hold_idx = u_dut.rd_hold_idx;

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // watched address and byte, fixed after reset
  logic [CODE_W-1:0] watch_code_q;
  logic [PIECE_OFS_W-1:0] watch_byte_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_code_q <= watch_code_i;
      watch_byte_q <= watch_byte_i;
    end
  end

  // environment: the arbiter grants against the registered room
  logic rdq_ok_q;
  logic wrq_ok_q;
  logic [CODE_W-1:0] ins_code;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdq_ok_q <= 1'b0;
      wrq_ok_q <= 1'b0;
    end else begin
      rdq_ok_q <= rdq_ok;
      wrq_ok_q <= wrq_ok;
    end
  end

  assign ins_code = code_of(ins_i.addr);

  always_comb begin
    assume (ins_i.addr == addr_of(ins_code));
    assume (!ins_valid_i || (ins_i.is_write ? wrq_ok_q : rdq_ok_q));
  end

  // environment: the scheduler picks one ready entry per cycle
  logic [DEPTH-1:0] rd_pick_onehot;
  logic [DEPTH-1:0] wr_pick_onehot;
  logic [DEPTH-1:0] rd_eligible;
  logic [DEPTH-1:0] wr_eligible;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_pick
    assign rd_pick_onehot[entry] = rd_pick_valid_i && (rd_pick_idx_i == IDX_W'(entry));
    assign wr_pick_onehot[entry] = wr_pick_valid_i && (wr_pick_idx_i == IDX_W'(entry));
  end

  assign rd_eligible = rd_valid & rd_ready;
  assign wr_eligible = wr_valid & wr_ready & ~wr_cas_block;

  always_comb begin
    if (rst_ni) begin
      assume (!(rd_pick_valid_i && wr_pick_valid_i));
      assume ((rd_pick_onehot & ~rd_eligible) == '0);
      assume ((wr_pick_onehot & ~wr_eligible) == '0);
    end else begin
      assume (!rd_pick_valid_i && !wr_pick_valid_i);
    end
  end

  // shadow fields of the entries and their arrival order
  logic [DEPTH-1:0][CODE_W-1:0] rd_code_q;
  logic [DEPTH-1:0] rd_need_q;
  logic [DEPTH-1:0][DATA_W-1:0] rd_expect_q;
  logic [DEPTH-1:0][CODE_W-1:0] wr_code_q;
  logic [DEPTH-1:0][DEPTH-1:0] rd_before_rd_q;
  logic [DEPTH-1:0][DEPTH-1:0] wr_before_wr_q;
  logic [DEPTH-1:0][DEPTH-1:0] rd_before_wr_q;

  // shadow of insertion stage 2
  logic s2_valid_q;
  logic s2_write_q;
  logic [CODE_W-1:0] s2_code_q;
  logic s2_byte_q;
  logic [DATA_W-1:0] s2_data_q;
  logic s2_watched;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_write_q <= 1'b0;
      s2_code_q  <= '0;
      s2_byte_q  <= 1'b0;
      s2_data_q  <= '0;
    end else begin
      s2_valid_q <= ins_valid_i;
      s2_write_q <= ins_i.is_write;
      s2_code_q  <= ins_code;
      s2_byte_q  <= ins_i.mask[watch_byte_q];
      s2_data_q  <= ins_data_i;
    end
  end

  assign s2_watched = s2_valid_q && (s2_code_q == watch_code_q) && s2_byte_q;

  // specification memory at the watched byte, in arrival order
  logic [DATA_W-1:0] spec_q;
  logic [DATA_W-1:0] device_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      spec_q <= memory_init_i;
    end else if (s2_watched && s2_write_q) begin
      spec_q <= s2_data_q;
    end
  end

  // write data buffer at the watched byte
  logic [DEPTH-1:0] slot_has_q;
  logic [DEPTH-1:0][DATA_W-1:0] slot_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_has_q  <= '0;
      slot_data_q <= '0;
    end else if (wb_we) begin
      slot_has_q[wb_slot]  <= s2_byte_q;
      slot_data_q[wb_slot] <= s2_data_q;
    end
  end

  // device memory at the watched byte, written by the WR of a write entry
  logic wr_picked_q;
  logic [IDX_W-1:0] wr_picked_idx_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      device_q <= memory_init_i;
      wr_picked_q <= 1'b0;
      wr_picked_idx_q <= '0;
    end else begin
      if (wr_pick_valid_i && (wr_code_q[wr_pick_idx_i] == watch_code_q)
          && slot_has_q[wr_pick_idx_i]) begin
        device_q <= slot_data_q[wr_pick_idx_i];
      end
      wr_picked_q <= wr_pick_valid_i;
      wr_picked_idx_q <= wr_pick_idx_i;
    end
  end

  // entry fields and order at allocation
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_code_q <= '0;
      rd_need_q <= '0;
      rd_expect_q <= '0;
      wr_code_q <= '0;
      rd_before_rd_q <= '0;
      wr_before_wr_q <= '0;
      rd_before_wr_q <= '0;
    end else begin
      if (rd_alloc) begin
        rd_code_q[rd_alloc_idx]   <= s2_code_q;
        rd_need_q[rd_alloc_idx]   <= s2_watched;
        rd_expect_q[rd_alloc_idx] <= spec_q;
        for (int entry = 0; entry < DEPTH; entry++) begin
          rd_before_rd_q[entry][rd_alloc_idx] <= (entry != int'(rd_alloc_idx));
          rd_before_rd_q[rd_alloc_idx][entry] <= 1'b0;
          rd_before_wr_q[rd_alloc_idx][entry] <= 1'b0;
        end
      end
      if (wr_alloc) begin
        wr_code_q[wr_alloc_idx] <= s2_code_q;
        for (int entry = 0; entry < DEPTH; entry++) begin
          wr_before_wr_q[entry][wr_alloc_idx] <= (entry != int'(wr_alloc_idx));
          wr_before_wr_q[wr_alloc_idx][entry] <= 1'b0;
          rd_before_wr_q[entry][wr_alloc_idx] <= 1'b1;
        end
      end
    end
  end

  // forward engine, two requests in flight, done in request order
  logic [FWD_DEPTH-1:0] fwd_valid_q;
  logic [FWD_DEPTH-1:0][IDX_W-1:0] fwd_slot_q;
  logic [FWD_DEPTH-1:0] fwd_need_q;
  logic [FWD_DEPTH-1:0][DATA_W-1:0] fwd_expect_q;

  assign fwd_done_slot = fwd_slot_q[0];

  always_comb begin
    assume (!fwd_req_ready_i || !fwd_valid_q[FWD_DEPTH-1]);
    assume (!fwd_done_i || fwd_valid_q[0]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fwd_valid_q  <= '0;
      fwd_slot_q   <= '0;
      fwd_need_q   <= '0;
      fwd_expect_q <= '0;
    end else begin
      logic [FWD_DEPTH-1:0] valid;
      logic [FWD_DEPTH-1:0][IDX_W-1:0] slot;
      logic [FWD_DEPTH-1:0] need;
      logic [FWD_DEPTH-1:0][DATA_W-1:0] expected;
      valid = fwd_valid_q;
      slot = fwd_slot_q;
      need = fwd_need_q;
      expected = fwd_expect_q;
      if (fwd_done_i) begin
        for (int place = 0; place < FWD_DEPTH - 1; place++) begin
          valid[place] = valid[place+1];
          slot[place] = slot[place+1];
          need[place] = need[place+1];
          expected[place] = expected[place+1];
        end
        valid[FWD_DEPTH-1] = 1'b0;
      end
      if (fwd_req_valid) begin
        if (valid[0]) begin
          valid[1] = 1'b1;
          slot[1] = fwd_req_slot;
          need[1] = s2_watched;
          expected[1] = spec_q;
        end else begin
          valid[0] = 1'b1;
          slot[0] = fwd_req_slot;
          need[0] = s2_watched;
          expected[0] = spec_q;
        end
      end
      fwd_valid_q  <= valid;
      fwd_slot_q   <= slot;
      fwd_need_q   <= need;
      fwd_expect_q <= expected;
    end
  end

  // previous cycle
  logic [DEPTH-1:0] rd_valid_q;
  logic [DEPTH-1:0] wr_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_valid_q <= '0;
      wr_valid_q <= '0;
    end else begin
      rd_valid_q <= rd_valid;
      wr_valid_q <= wr_valid;
    end
  end

  // insertion pipeline state against the shadow
  logic prev_valid_q;
  logic [CODE_W-1:0] prev_code_q;
  logic [PIECE_BYTES-1:0] prev_mask_q;
  logic prev_rd_alloc_q;
  logic [IDX_W-1:0] prev_rd_idx_q;
  logic prev_wr_alloc_q;
  logic prev_wr_merge_q;
  logic [IDX_W-1:0] prev_wr_idx_q;
  logic [IDX_W-1:0] prev_latest_q;
  logic prev_fwd_q;
  logic rd_picked_q;
  logic [IDX_W-1:0] rd_picked_idx_q;
  logic [DEPTH-1:0] rd_next;
  logic [DEPTH-1:0] wr_next;
  logic [DEPTH-1:0] stage_bad;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_code_q <= '0;
      prev_mask_q <= '0;
      prev_rd_alloc_q <= 1'b0;
      prev_rd_idx_q <= '0;
      prev_wr_alloc_q <= 1'b0;
      prev_wr_merge_q <= 1'b0;
      prev_wr_idx_q <= '0;
      prev_latest_q <= '0;
      prev_fwd_q <= 1'b0;
      rd_picked_q <= 1'b0;
      rd_picked_idx_q <= '0;
    end else begin
      rd_picked_q <= rd_pick_valid_i;
      rd_picked_idx_q <= rd_pick_idx_i;
      prev_valid_q <= s2_valid_q;
      prev_code_q <= s2_code_q;
      prev_mask_q <= u_dut.u_ins.s2_q.mask;
      prev_rd_alloc_q <= rd_alloc;
      prev_rd_idx_q <= rd_alloc_idx;
      prev_wr_alloc_q <= wr_alloc;
      prev_wr_merge_q <= wr_merge;
      prev_wr_idx_q <= wr_alloc_idx;
      prev_latest_q <= latest_idx;
      prev_fwd_q <= fwd_req_valid;
    end
  end

  // completion of the queued writes in arrival order
  logic [DATA_W-1:0] completed;
  logic [ DEPTH-1:0] wr_watched;

  always_comb begin
    completed = device_q;
    for (int entry = 0; entry < DEPTH; entry++) begin
      wr_watched[entry] = wr_valid[entry] && (wr_code_q[entry] == watch_code_q)
          && slot_has_q[entry];
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic youngest;
      youngest = wr_watched[entry];
      for (int other = 0; other < DEPTH; other++) begin
        if (wr_watched[other] && wr_before_wr_q[entry][other]) begin
          youngest = 1'b0;
        end
      end
      if (youngest) begin
        completed = slot_data_q[entry];
      end
    end
  end

  // entries allocated and picked in the last cycle
  logic [DEPTH-1:0] rd_new;
  logic [DEPTH-1:0] wr_new;
  logic [DEPTH-1:0] rd_gone;
  logic [DEPTH-1:0] wr_gone;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_last
    assign rd_new[entry]  = prev_rd_alloc_q && (prev_rd_idx_q == IDX_W'(entry));
    assign wr_new[entry]  = prev_wr_alloc_q && (prev_wr_idx_q == IDX_W'(entry));
    assign rd_gone[entry] = rd_picked_q && (rd_picked_idx_q == IDX_W'(entry));
    assign wr_gone[entry] = wr_picked_q && (wr_picked_idx_q == IDX_W'(entry));
  end

  // entry relations
  logic [DEPTH-1:0] addr_bad;
  logic [DEPTH-1:0] latest_bad;
  logic [DEPTH-1:0] latest_twice;
  logic [DEPTH-1:0] war_bad;
  logic [DEPTH-1:0] waw_bad;
  logic [DEPTH-1:0] hold_bad;
  logic [DEPTH-1:0] stale_bad;
  logic [DEPTH-1:0] order_bad;
  logic oldest_stuck;

  always_comb begin
    addr_bad = '0;
    latest_bad = '0;
    latest_twice = '0;
    war_bad = '0;
    waw_bad = '0;
    hold_bad = '0;
    stale_bad = '0;
    order_bad = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic younger_same;
      if ((rd_valid[entry] && rd_addr[entry] != addr_of(
              rd_code_q[entry]
          )) || (wr_valid[entry] && wr_addr[entry] != addr_of(
              wr_code_q[entry]
          ))) begin
        addr_bad[entry] = 1'b1;
      end
      younger_same = 1'b0;
      for (int other = 0; other < DEPTH; other++) begin
        if (wr_valid[other] && other != entry && wr_code_q[other] == wr_code_q[entry]) begin
          if (wr_before_wr_q[entry][other]) begin
            younger_same = 1'b1;
          end
          if (wr_latest[entry] && wr_latest[other]) begin
            latest_twice[entry] = 1'b1;
          end
        end
        if (wr_valid[entry] && wr_war[entry][other] && (rd_code_q[other] != wr_code_q[entry]
            || !rd_before_wr_q[other][entry])) begin
          war_bad[entry] = 1'b1;
        end
        if (wr_valid[entry] && wr_war[entry][other] && !rd_valid[other]
            && !(wr_new[entry] && rd_gone[other])) begin
          stale_bad[entry] = 1'b1;
        end
        if (wr_valid[entry] && wr_waw[entry][other] && (wr_code_q[other] != wr_code_q[entry]
            || !wr_before_wr_q[other][entry])) begin
          waw_bad[entry] = 1'b1;
        end
        if (wr_valid[entry] && wr_waw[entry][other] && !wr_valid[other]
            && !(wr_new[entry] && wr_gone[other])) begin
          stale_bad[entry] = 1'b1;
        end
        if (other != entry && rd_valid[entry] && rd_valid[other]
            && rd_before_rd_q[entry][other] == rd_before_rd_q[other][entry]) begin
          order_bad[entry] = 1'b1;
        end
        if (other != entry && wr_valid[entry] && wr_valid[other]
            && wr_before_wr_q[entry][other] == wr_before_wr_q[other][entry]) begin
          order_bad[entry] = 1'b1;
        end
      end
      if (wr_valid[entry] && (wr_latest[entry] == younger_same)) begin
        latest_bad[entry] = 1'b1;
      end
      if (rd_hold[entry] && (wr_code_q[rd_hold_idx[entry]] != rd_code_q[entry]
          || rd_before_wr_q[entry][rd_hold_idx[entry]])) begin
        hold_bad[entry] = 1'b1;
      end
      if (rd_hold[entry] && !wr_valid[rd_hold_idx[entry]]
          && !(rd_new[entry] && wr_gone[rd_hold_idx[entry]])) begin
        stale_bad[entry] = 1'b1;
      end
    end
  end

  // The oldest entry of both queues can always go, unless it is a write waiting for its
  // forward copies.
  logic [DEPTH-1:0] rd_oldest;
  logic [DEPTH-1:0] wr_oldest;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      rd_oldest[entry] = rd_valid[entry];
      wr_oldest[entry] = wr_valid[entry];
      for (int other = 0; other < DEPTH; other++) begin
        if (rd_valid[other] && rd_before_rd_q[other][entry]) begin
          rd_oldest[entry] = 1'b0;
        end
        if (wr_valid[other] && !rd_before_wr_q[entry][other]) begin
          rd_oldest[entry] = 1'b0;
        end
        if (wr_valid[other] && wr_before_wr_q[other][entry]) begin
          wr_oldest[entry] = 1'b0;
        end
        if (rd_valid[other] && rd_before_wr_q[other][entry]) begin
          wr_oldest[entry] = 1'b0;
        end
      end
    end
  end

  // an entry allocated in the last cycle can wait one cycle on a dependency picked in that cycle
  logic [DEPTH-1:0] rd_stale;
  logic [DEPTH-1:0] wr_stale;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_stale
    assign rd_stale[entry] = rd_hold[entry] && !wr_valid[rd_hold_idx[entry]];
    assign wr_stale[entry] = |(wr_war[entry] & ~rd_valid) || |(wr_waw[entry] & ~wr_valid);
  end

  assign oldest_stuck = |(rd_oldest & ~rd_ready & ~rd_stale)
      || |(wr_oldest & ~wr_ready & ~wr_pinned & ~wr_stale);

  // shadow invariants of the data
  logic [DEPTH-1:0] expect_bad;
  logic [FWD_DEPTH-1:0] forward_bad;
  logic [DEPTH-1:0] pins_bad;

  always_comb begin
    expect_bad = '0;
    for (int read = 0; read < DEPTH; read++) begin
      logic [DATA_W-1:0] value;
      value = device_q;
      for (int write = 0; write < DEPTH; write++) begin
        logic youngest;
        youngest = wr_watched[write] && !rd_before_wr_q[read][write];
        for (int other = 0; other < DEPTH; other++) begin
          if (wr_watched[other] && !rd_before_wr_q[read][other]
              && wr_before_wr_q[write][other]) begin
            youngest = 1'b0;
          end
        end
        if (youngest) begin
          value = slot_data_q[write];
        end
      end
      expect_bad[read] = rd_valid[read] && rd_need_q[read] && (rd_expect_q[read] != value);
    end
  end

  for (genvar place = 0; place < FWD_DEPTH; place++) begin : g_forward
    assign forward_bad[place] = fwd_valid_q[place] && (!wr_valid[fwd_slot_q[place]]
        || (fwd_need_q[place] && (!slot_has_q[fwd_slot_q[place]]
        || slot_data_q[fwd_slot_q[place]] != fwd_expect_q[place])));
  end

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_pins
    logic [FWD_DEPTH:0] pending;

    always_comb begin
      pending = '0;
      for (int place = 0; place < FWD_DEPTH; place++) begin
        if (fwd_valid_q[place] && fwd_slot_q[place] == IDX_W'(entry)) begin
          pending = pending + 1'b1;
        end
      end
    end

    assign pins_bad[entry] = 32'(u_dut.u_wr.wr_pins_q[entry]) != 32'(pending);
  end

  // entries leave only when picked and arrive only when allocated
  assign rd_next = (rd_valid_q & ~(rd_picked_q ? DEPTH'(1) << rd_picked_idx_q : '0))
      | (prev_rd_alloc_q ? DEPTH'(1) << prev_rd_idx_q : '0);
  assign wr_next = (wr_valid_q & ~(wr_picked_q ? DEPTH'(1) << wr_picked_idx_q : '0))
      | (prev_wr_alloc_q ? DEPTH'(1) << prev_wr_idx_q : '0);

  always_comb begin
    stage_bad = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (s2_valid_q && (!rd_valid_q[entry] && u_dut.u_ins.s2_rd_match_q[entry]
          || !wr_valid_q[entry] && u_dut.u_ins.s2_wr_match_q[entry]
          || rd_valid_q[entry] && rd_valid[entry]
          && u_dut.u_ins.s2_rd_match_q[entry] != (rd_code_q[entry] == s2_code_q)
          || wr_valid_q[entry] && wr_valid[entry]
          && u_dut.u_ins.s2_wr_match_q[entry] != (wr_code_q[entry] == s2_code_q)
          || wr_valid_q[entry] && wr_valid[entry]
          && !(prev_wr_merge_q && prev_latest_q == IDX_W'(entry))
          && u_dut.u_ins.s2_wr_cover_q[entry]
          != ((u_dut.u_ins.s2_q.mask & ~u_dut.u_wr.wr_mask_q[entry]) == '0))) begin
        stage_bad[entry] = 1'b1;
      end
    end
  end

  // issue order, merge and forward sources
  logic read_first_bad;
  logic write_first_bad;
  logic merge_bad;
  logic [DEPTH-1:0] mask_bad;

  always_comb begin
    read_first_bad = 1'b0;
    write_first_bad = 1'b0;
    merge_bad = wr_merge && wr_pinned[latest_idx];
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (rd_pick_valid_i && wr_valid[entry] && wr_code_q[entry] == rd_code_q[rd_pick_idx_i]
          && !rd_before_wr_q[rd_pick_idx_i][entry]) begin
        read_first_bad = 1'b1;
      end
      if (wr_pick_valid_i && wr_valid[entry] && wr_code_q[entry] == wr_code_q[wr_pick_idx_i]
          && wr_before_wr_q[entry][wr_pick_idx_i]) begin
        write_first_bad = 1'b1;
      end
      if (wr_pick_valid_i && rd_valid[entry] && rd_code_q[entry] == wr_code_q[wr_pick_idx_i]
          && rd_before_wr_q[entry][wr_pick_idx_i]) begin
        write_first_bad = 1'b1;
      end
      if (wr_merge && rd_valid[entry] && rd_code_q[entry] == s2_code_q) begin
        merge_bad = 1'b1;
      end
      mask_bad[entry] = wr_valid[entry]
          && (slot_has_q[entry] != u_dut.u_wr.wr_mask_q[entry][watch_byte_q]);
    end
  end

  // arrival order is transitive across the queues, and only watched entries carry data checks
  logic [DEPTH-1:0] cross_bad;
  logic need_bad;

  always_comb begin
    cross_bad = '0;
    need_bad  = 1'b0;
    for (int read = 0; read < DEPTH; read++) begin
      if (rd_valid[read] && rd_need_q[read] && rd_code_q[read] != watch_code_q) begin
        need_bad = 1'b1;
      end
      for (int write = 0; write < DEPTH; write++) begin
        for (int other = 0; other < DEPTH; other++) begin
          if (rd_valid[read] && wr_valid[write] && wr_valid[other]
              && wr_before_wr_q[write][other] && rd_before_wr_q[read][write]
              && !rd_before_wr_q[read][other]) begin
            cross_bad[read] = 1'b1;
          end
          if (wr_valid[write] && rd_valid[read] && rd_valid[other]
              && rd_before_rd_q[read][other] && rd_before_wr_q[other][write]
              && !rd_before_wr_q[read][write]) begin
            cross_bad[read] = 1'b1;
          end
          if (rd_valid[read] && rd_valid[write] && rd_valid[other] && rd_before_rd_q[read][write]
              && rd_before_rd_q[write][other] && !rd_before_rd_q[read][other]) begin
            cross_bad[read] = 1'b1;
          end
          if (wr_valid[read] && wr_valid[write] && wr_valid[other] && wr_before_wr_q[read][write]
              && wr_before_wr_q[write][other] && !wr_before_wr_q[read][other]) begin
            cross_bad[read] = 1'b1;
          end
        end
      end
    end
    for (int place = 0; place < FWD_DEPTH; place++) begin
      if (fwd_valid_q[place] && fwd_need_q[place] && wr_code_q[fwd_slot_q[place]] != watch_code_q) begin
        need_bad = 1'b1;
      end
    end
  end

  // every older entry to the same address is a dependency
  logic [DEPTH-1:0] complete_bad;

  always_comb begin
    complete_bad = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      for (int other = 0; other < DEPTH; other++) begin
        if (wr_valid[entry] && wr_valid[other] && wr_code_q[other] == wr_code_q[entry]
            && wr_before_wr_q[other][entry] && wr_waw[entry] == '0) begin
          complete_bad[entry] = 1'b1;
        end
        if (wr_valid[entry] && rd_valid[other] && rd_code_q[other] == wr_code_q[entry]
            && rd_before_wr_q[other][entry] && !wr_war[entry][other]) begin
          complete_bad[entry] = 1'b1;
        end
        if (rd_valid[entry] && wr_valid[other] && wr_code_q[other] == rd_code_q[entry]
            && !rd_before_wr_q[entry][other] && !rd_hold[entry]) begin
          complete_bad[entry] = 1'b1;
        end

        // holds and WAW name the nearest older write
        if (rd_hold[entry] && wr_valid[other] && wr_code_q[other] == rd_code_q[entry]
            && !rd_before_wr_q[entry][other] && wr_before_wr_q[rd_hold_idx[entry]][other]) begin
          complete_bad[entry] = 1'b1;
        end

        // a hold or WAW bit on a write picked in the last cycle leaves no older write behind
        if (rd_hold[entry] && !wr_valid[rd_hold_idx[entry]] && wr_valid[other]
            && wr_code_q[other] == rd_code_q[entry] && !rd_before_wr_q[entry][other]) begin
          complete_bad[entry] = 1'b1;
        end
        if (wr_valid[entry] && |(wr_waw[entry] & ~wr_valid) && wr_valid[other]
            && wr_code_q[other] == wr_code_q[entry] && wr_before_wr_q[other][entry]) begin
          complete_bad[entry] = 1'b1;
        end
        for (int middle = 0; middle < DEPTH; middle++) begin
          if (wr_valid[entry] && wr_waw[entry][other] && wr_valid[middle]
              && wr_code_q[middle] == wr_code_q[entry] && wr_before_wr_q[other][middle]
              && wr_before_wr_q[middle][entry]) begin
            complete_bad[entry] = 1'b1;
          end
        end
      end
      if (wr_valid[entry] && wr_before_wr_q[entry][entry] || rd_valid[entry]
          && rd_before_rd_q[entry][entry]) begin
        complete_bad[entry] = 1'b1;
      end
    end
  end

  logic [2:0] depend_ok;

  assign depend_ok = {complete_bad == '0, !read_first_bad, !write_first_bad};

  // order and bookkeeping
  logic [32:0] control_ok;
  logic [ 3:0] stage_ok;

  assign control_ok = {
    !u_dut.u_ins.target_open || (u_dut.u_ins.latest & ~u_dut.u_ins.block_ahead_q) == '0,
    !(wr_merge || fwd_req_valid) || wr_cas_block[latest_idx],
    u_dut.u_wr.wr_picked_q == (wr_picked_q ? DEPTH'(1) << wr_picked_idx_q : '0)
        && u_dut.u_wr.rd_picked_q == rd_picked_q
        && (!rd_picked_q || u_dut.u_wr.rd_picked_idx_q == rd_picked_idx_q)
        && u_dut.u_rd.wr_picked_q == wr_picked_q
        && (!wr_picked_q || u_dut.u_rd.wr_picked_idx_q == wr_picked_idx_q)
        && (rd_new & rd_gone) == '0 && (wr_new & wr_gone) == '0,
    stale_bad == '0,
    (!prev_rd_alloc_q || (prev_valid_q && rd_code_q[prev_rd_idx_q] == prev_code_q))
        && (!prev_wr_alloc_q || (prev_valid_q && wr_code_q[prev_wr_idx_q] == prev_code_q))
        && (!prev_wr_merge_q || (prev_valid_q && wr_code_q[prev_latest_q] == prev_code_q)),
    cross_bad == '0,
    !need_bad,
    !merge_bad,
    !fwd_req_valid || (fwd_req_slot == latest_idx && wr_valid[latest_idx] && wr_latest[latest_idx]
        && wr_code_q[latest_idx] == s2_code_q && !wr_pick_onehot[latest_idx]),
    wb_we == (s2_valid_q && s2_write_q) && (!wb_we || wb_slot == (wr_merge ? latest_idx
        : wr_alloc_idx)),
    !(wb_we && wr_picked_q && wb_slot == wr_picked_idx_q),
    latest_twice == '0,
    latest_bad == '0,
    war_bad == '0,
    waw_bad == '0,
    hold_bad == '0,
    !oldest_stuck,
    (32'(rd_alloc) + 32'(fwd_req_valid)) == 32'(s2_valid_q && !s2_write_q),
    (32'(wr_alloc) + 32'(wr_merge)) == 32'(s2_valid_q && s2_write_q),
    !rd_alloc || !rd_valid[rd_alloc_idx],
    !wr_alloc || !(wr_valid[wr_alloc_idx] || (wr_picked_q && wr_picked_idx_q == wr_alloc_idx)),
    !wr_merge || (wr_valid[latest_idx] && !wr_pick_onehot[latest_idx]),
    rd_valid == rd_next,
    wr_valid == wr_next,
    addr_bad == '0,
    order_bad == '0,
    pins_bad == '0,
    u_dut.u_ins.s2_valid_q == s2_valid_q,
    !s2_valid_q || (u_dut.u_ins.s2_q.is_write == s2_write_q && u_dut.u_ins.s2_q.addr == addr_of(
        s2_code_q
    ) && u_dut.u_ins.s2_q.mask[watch_byte_q] == s2_byte_q),
    u_dut.u_ins.prev_rd_alloc_q == prev_rd_alloc_q
        && (!prev_rd_alloc_q || u_dut.u_ins.prev_rd_idx_q == prev_rd_idx_q),
    u_dut.u_ins.prev_wr_alloc_q == prev_wr_alloc_q && u_dut.u_ins.prev_wr_merge_q == prev_wr_merge_q
        && (!prev_wr_alloc_q || u_dut.u_ins.prev_wr_idx_q == prev_wr_idx_q),
    u_dut.u_ins.pinned_prev_q == (prev_fwd_q ? DEPTH'(1) << prev_latest_q : '0),
    32'(rd_count) == 32'($countones(
        rd_valid
    )) && 32'(wr_count) == 32'($countones(
        wr_valid
    )) && (u_dut.u_wr.wr_latest_q & ~wr_valid) == '0
  };

  // stage 1 compare results carried into stage 2
  assign stage_ok = {
    !s2_valid_q || (u_dut.u_ins.s2_ahead_same_q == (prev_valid_q && prev_code_q == s2_code_q)
        && u_dut.u_ins.s2_ahead_cover_q == ((u_dut.u_ins.s2_q.mask & ~prev_mask_q) == '0)),
    stage_bad == '0,
    mask_bad == '0,
    !fwd_req_valid || !s2_watched || slot_has_q[fwd_req_slot]
  };

  if (TASK == TASK_ORDER) begin : g_order
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        // stage 1 blocked every write that stage 2 may pin or merge into
        block_ahead_a : assert (control_ok[32]);
        target_blocked_a : assert (control_ok[31]);

        // a dependency on an entry picked in the cycle of its allocation lasts one cycle
        stale_once_a : assert (control_ok[29]);
        picks_last_a : assert (control_ok[30]);
        prev_piece_a : assert (control_ok[28]);
        order_cross_a : assert (control_ok[27]);
        need_watched_a : assert (control_ok[26]);
        merge_source_a : assert (control_ok[25]);
        forward_source_a : assert (control_ok[24]);
        buffer_slot_a : assert (control_ok[23]);
        slot_not_read_a : assert (control_ok[22]);

        // at most one latest write per address, and it is the youngest
        latest_one_a : assert (control_ok[21]);
        latest_youngest_a : assert (control_ok[20]);

        // dependencies point only at older entries
        war_older_a : assert (control_ok[19]);
        waw_older_a : assert (control_ok[18]);
        hold_older_a : assert (control_ok[17]);
        oldest_free_a : assert (control_ok[16]);

        // no entry lost or duplicated
        read_once_a : assert (control_ok[15]);
        write_once_a : assert (control_ok[14]);
        read_free_a : assert (control_ok[13]);
        write_free_a : assert (control_ok[12]);
        merge_live_a : assert (control_ok[11]);
        read_kept_a : assert (control_ok[10]);
        write_kept_a : assert (control_ok[9]);

        // shadow state against the design
        addr_kept_a : assert (control_ok[8]);
        order_total_a : assert (control_ok[7]);
        pins_pending_a : assert (control_ok[6]);
        stage_valid_a : assert (control_ok[5]);
        stage_piece_a : assert (control_ok[4]);
        prev_read_a : assert (control_ok[3]);
        prev_write_a : assert (control_ok[2]);
        pinned_prev_a : assert (control_ok[1]);
        counts_a : assert (control_ok[0]);
      end
    end
  end else if (TASK != TASK_BUG) begin : g_order_proved
    always_comb begin
      if (rst_ni) begin
        assume (control_ok == '1);
      end
    end
  end

  if (TASK == TASK_STAGE) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        stage_ahead_a : assert (stage_ok[3]);
        stage_match_a : assert (stage_ok[2]);
        slot_mask_a : assert (stage_ok[1]);
        forward_cover_a : assert (stage_ok[0]);
      end
    end
  end else if (TASK != TASK_ORDER && TASK != TASK_BUG) begin : g_stage_proved
    always_comb begin
      if (rst_ni) begin
        assume (stage_ok == '1);
      end
    end
  end

  if (TASK == TASK_DEPEND) begin : g_depend
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        // a read issues after, and a write before, every entry it depends on
        depend_complete_a : assert (depend_ok[2]);
        read_first_a : assert (depend_ok[1]);
        write_first_a : assert (depend_ok[0]);
      end
    end
  end else if (TASK != TASK_ORDER && TASK != TASK_STAGE && TASK != TASK_BUG) begin : g_depend_proved
    always_comb begin
      if (rst_ni) begin
        assume (depend_ok == '1);
      end
    end
  end

  // a read is served with the bytes of the latest write accepted ahead of it
  if (TASK == TASK_DATA) begin : g_data
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        read_data_a :
        assert (!rd_pick_valid_i || !rd_need_q[rd_pick_idx_i]
                || (device_q == rd_expect_q[rd_pick_idx_i]));
        forward_data_a :
        assert (!fwd_done_i || !fwd_need_q[0]
                || (slot_has_q[fwd_slot_q[0]] && slot_data_q[fwd_slot_q[0]] == fwd_expect_q[0]));
        completion_a : assert (completed == spec_q);
        read_expect_a : assert (expect_bad == '0);
        forward_expect_a : assert (forward_bad == '0);
      end
    end
  end

  // the same two data checks alone, from reset, for the run with a deliberate test bug
  if (TASK == TASK_BUG) begin : g_bug
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        read_data_a :
        assert (!rd_pick_valid_i || !rd_need_q[rd_pick_idx_i]
                || (device_q == rd_expect_q[rd_pick_idx_i]));
        forward_data_a :
        assert (!fwd_done_i || !fwd_need_q[0]
                || (slot_has_q[fwd_slot_q[0]] && slot_data_q[fwd_slot_q[0]] == fwd_expect_q[0]));
      end
    end
  end

  // wait of every entry since its allocation
  logic [DEPTH-1:0][WAIT_W-1:0] rd_wait_q;
  logic [DEPTH-1:0][WAIT_W-1:0] wr_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_wait_q <= '0;
      wr_wait_q <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (!rd_valid[entry]) begin
          rd_wait_q[entry] <= '0;
        end else if (rd_wait_q[entry] <= WAIT_W'(WAIT_BOUND)) begin
          rd_wait_q[entry] <= rd_wait_q[entry] + 1'b1;
        end
        if (!wr_valid[entry]) begin
          wr_wait_q[entry] <= '0;
        end else if (wr_wait_q[entry] <= WAIT_W'(WAIT_BOUND)) begin
          wr_wait_q[entry] <= wr_wait_q[entry] + 1'b1;
        end
      end
    end
  end

  // fair picks: the oldest eligible entry of both queues, forwards done in the next cycle
  if (TASK == TASK_WAIT || TASK == TASK_DRAIN) begin : g_fair
    logic [DEPTH-1:0] rd_first;
    logic [DEPTH-1:0] wr_first;

    always_comb begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        rd_first[entry] = rd_eligible[entry];
        wr_first[entry] = wr_eligible[entry];
        for (int other = 0; other < DEPTH; other++) begin
          if (rd_eligible[other] && rd_before_rd_q[other][entry]) begin
            rd_first[entry] = 1'b0;
          end
          if (wr_eligible[other] && !rd_before_wr_q[entry][other]) begin
            rd_first[entry] = 1'b0;
          end
          if (wr_eligible[other] && wr_before_wr_q[other][entry]) begin
            wr_first[entry] = 1'b0;
          end
          if (rd_eligible[other] && rd_before_wr_q[other][entry]) begin
            wr_first[entry] = 1'b0;
          end
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assume ((rd_eligible == '0 && wr_eligible == '0) || |(rd_pick_onehot & rd_first)
                || |(wr_pick_onehot & wr_first));
        assume (fwd_req_ready_i);
        assume (fwd_done_i == fwd_valid_q[0]);
      end
    end
  end

  // every entry leaves within the bound while pieces keep arriving
  if (TASK == TASK_WAIT) begin : g_wait
    logic [DEPTH-1:0] wait_bad;

    always_comb begin
      if (rst_ni) begin
        assume (sched_cfg_i.age_cap == WAIT_AGE_CAP);
      end
    end

    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
      assign wait_bad[entry] = (rd_wait_q[entry] > WAIT_W'(WAIT_BOUND))
          || (wr_wait_q[entry] > WAIT_W'(WAIT_BOUND));
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        wait_a : assert (wait_bad == '0);
      end
    end
  end

  // once intake stops, the queues are empty within the bound
  if (TASK == TASK_DRAIN) begin : g_drain
    logic quiet_q;
    logic [WAIT_W-1:0] quiet_count_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        quiet_q <= 1'b0;
        quiet_count_q <= '0;
      end else begin
        quiet_q <= quiet_q || quiet_i;
        if (quiet_q && quiet_count_q <= WAIT_W'(DRAIN_BOUND)) begin
          quiet_count_q <= quiet_count_q + 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_ni) begin
        assume (!quiet_q || !ins_valid_i);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        drain_a :
        assert (quiet_count_q < WAIT_W'(DRAIN_BOUND) || (rd_valid == '0 && wr_valid == '0
                && !s2_valid_q && fwd_valid_q == '0));
      end
    end
  end

endmodule
