module ydm_txq_ecc_fv
  import ydm_pkg::*;
#(
    parameter int unsigned AGE_CAP = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ecc_wr_ready_i,
    input logic ins_valid_i,
    input logic ins_write_i,
    input logic [2:0] ins_code_i,
    input logic ins_full_i,
    input logic ins_fill_i,
    input logic rd_pick_valid_i,
    input logic [1:0] rd_pick_idx_i,
    input logic rd_pick_check_i,
    input logic wr_pick_valid_i,
    input logic [1:0] wr_pick_idx_i,
    input logic fwd_req_ready_i,
    input logic fwd_done_i,
    input logic fill_done_i,
    input logic [1:0] fill_done_slot_i,
    input logic ecc_hit_i,
    input logic ecc_free_i,
    input logic ecc_alloc_valid_i,
    input logic [2:0] ecc_alloc_code_i,
    input logic ecc_evict_i
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned IDX_W = 2;
  localparam int unsigned CODE_W = 3;
  localparam int unsigned FWD_DEPTH = 2;

  // Three address bits in two banks: column bit 0, bank bit 0 and row bit 0. Both columns of
  // one bank and row fall in one ECC group, so a group holds two pieces.
  function automatic dram_addr_t addr_of(logic [CODE_W-1:0] code);
    dram_addr_t addr;
    addr = '0;
    addr.col[0] = code[0];
    addr.ba[0] = code[1];
    addr.row[0] = code[2];
    return addr;
  endfunction

  function automatic logic [CODE_W-2:0] group_of(logic [CODE_W-1:0] code);
    return code[CODE_W-1:1];
  endfunction

  // design
  sched_cfg_t sched_cfg;
  ins_req_t ins;
  logic [PIECE_BYTES-1:0] ins_need;
  ecc_alloc_t ecc_alloc;
  ecc_alloc_t ecc_alloc_q;
  logic rdq_ok;
  logic wrq_ok;
  logic [DEPTH-1:0] rd_valid;
  logic [DEPTH-1:0] rd_ready;
  logic [DEPTH-1:0] rd_checked;
  logic [DEPTH-1:0] wr_valid;
  logic [DEPTH-1:0] wr_ready;
  logic [DEPTH-1:0] wr_cas_block;
  logic [DEPTH-1:0] wr_check;
  logic wb_we;
  logic wb_merge;
  logic [IDX_W-1:0] wb_slot;
  logic fwd_req_valid;
  logic [IDX_W-1:0] fwd_req_slot;
  logic [IDX_W-1:0] fwd_done_slot;

  always_comb begin
    sched_cfg = '0;
    sched_cfg.age_cap = $bits(sched_cfg.age_cap)'(AGE_CAP);
    ins = '0;
    ins.is_write = ins_write_i;
    ins.addr = addr_of(ins_code_i);
    ins.mask = ins_full_i ? '1 : PIECE_BYTES'(1);
    ins_need = ins_fill_i ? PIECE_BYTES'(8'hfe) : ins.mask;
    ecc_alloc = '0;
    ecc_alloc.valid = ecc_alloc_valid_i;
    ecc_alloc.group = ecc_group_of(addr_of(ecc_alloc_code_i));
  end

  ydm_txq #(
      .RDQ_DEPTH(DEPTH),
      .WRQ_DEPTH(DEPTH)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .age_stop_i      (1'b0),
      .ecc_en_i        (1'b1),
      .ecc_wr_ready_i  (ecc_wr_ready_i),
      .sched_cfg_i     (sched_cfg),
      .ins_valid_i     (ins_valid_i),
      .ins_i           (ins),
      .ins_fill_i      (ins_fill_i),
      .ins_need_i      (ins_need),
      .rdq_ok_o        (rdq_ok),
      .wrq_ok_o        (wrq_ok),
      .bank_open_i     ('0),
      .bank_row_i      ('0),
      .slot_i          ('0),
      .rd_pick_valid_i (rd_pick_valid_i),
      .rd_pick_idx_i   (rd_pick_idx_i),
      .rd_pick_check_i (rd_pick_check_i),
      .wr_pick_valid_i (wr_pick_valid_i),
      .wr_pick_idx_i   (wr_pick_idx_i),
      .rd_valid_o      (rd_valid),
      .rd_ready_o      (rd_ready),
      .rd_hit_o        (),
      .rd_urgent_o     (),
      .rd_addr_o       (),
      .rd_owner_o      (),
      .rd_seq_o        (),
      .rd_older_o      (),
      .wr_valid_o      (wr_valid),
      .wr_ready_o      (wr_ready),
      .wr_hit_o        (),
      .wr_urgent_o     (),
      .wr_held_on_o    (),
      .wr_addr_o       (),
      .wr_seq_o        (),
      .wr_older_o      (),
      .wr_cas_block_o  (wr_cas_block),
      .wr_check_o      (wr_check),
      .wr_gather_o     (),
      .rd_count_o      (),
      .wr_count_o      (),
      .ins_s1_valid_o  (),
      .ins_s1_port_o   (),
      .wb_we_o         (wb_we),
      .wb_merge_o      (wb_merge),
      .wb_slot_o       (wb_slot),
      .fwd_req_valid_o (fwd_req_valid),
      .fwd_req_slot_o  (fwd_req_slot),
      .fwd_req_owner_o (),
      .fwd_req_need_o  (),
      .fwd_req_ready_i (fwd_req_ready_i),
      .fwd_done_i      (fwd_done_i),
      .fwd_done_slot_i (fwd_done_slot),
      .fill_done_i     (fill_done_i),
      .fill_done_slot_i(fill_done_slot_i),
      .rd_fill_o       (),
      .ecc_group_o     (),
      .ecc_hit_i       (ecc_hit_i),
      .ecc_line_i      ('0),
      .ecc_free_i      (ecc_free_i),
      .ecc_alloc_i     (ecc_alloc),
      .ecc_prev_i      (ecc_alloc_q),
      .ecc_evict_i     (ecc_evict_i),
      .ecc_victim_i    ('0),
      .rd_checked_o    (rd_checked),
      .rd_ecc_line_o   (),
      .rd_own_check_o  (),
      .rd_need_o       (),
      .ecc_keep_o      (),
      .ecc_keep_line_o ()
  );

  // decisions of insertion stage 2, read for bookkeeping only
  logic rd_alloc;
  logic [IDX_W-1:0] rd_alloc_idx;
  logic wr_alloc;
  logic [IDX_W-1:0] wr_alloc_idx;

  assign rd_alloc = u_dut.rd_alloc;
  assign rd_alloc_idx = u_dut.rd_alloc_idx;
  assign wr_alloc = u_dut.wr_alloc;
  assign wr_alloc_idx = u_dut.wr_alloc_idx;

  // reset in the first cycle only
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // environment: the arbiter grants against the registered room
  logic rdq_ok_q;
  logic wrq_ok_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rdq_ok_q <= 1'b0;
      wrq_ok_q <= 1'b0;
      ecc_alloc_q <= '0;
    end else begin
      rdq_ok_q <= rdq_ok;
      wrq_ok_q <= wrq_ok;
      ecc_alloc_q <= ecc_alloc;
    end
  end

  // A write that writes word 0 in part comes with its fill and needs room in both queues.
  always_comb begin
    assume (!ins_valid_i || (ins_write_i ? wrq_ok_q : rdq_ok_q));
    assume (!ins_fill_i || (ins_valid_i && ins_write_i && !ins_full_i && rdq_ok_q));
  end

  // Environment: one CAS a cycle of a ready entry. A read without a cache line issues its
  // check RD first. The cache is left free, so its lookups, broadcasts and evictions take any
  // value, all on line 0.
  logic [DEPTH-1:0] rd_pick_onehot;
  logic [DEPTH-1:0] wr_pick_onehot;
  logic rd_data_pick;

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_pick
    assign rd_pick_onehot[entry] = rd_pick_valid_i && (rd_pick_idx_i == IDX_W'(entry));
    assign wr_pick_onehot[entry] = wr_pick_valid_i && (wr_pick_idx_i == IDX_W'(entry));
  end

  assign rd_data_pick = rd_pick_valid_i && !rd_pick_check_i;

  always_comb begin
    if (rst_ni) begin
      assume (!(rd_pick_valid_i && wr_pick_valid_i));
      assume ((rd_pick_onehot & ~(rd_valid & rd_ready)) == '0);
      assume ((wr_pick_onehot & ~(wr_valid & wr_ready & ~wr_cas_block)) == '0);
      assume (!rd_pick_valid_i || (rd_pick_check_i == !rd_checked[rd_pick_idx_i]));
    end else begin
      assume (!rd_pick_valid_i && !wr_pick_valid_i);
    end
  end

  // shadow of insertion stage 2
  logic s2_valid_q;
  logic s2_write_q;
  logic s2_fill_q;
  logic [CODE_W-1:0] s2_code_q;
  logic s2_reader;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_write_q <= 1'b0;
      s2_fill_q  <= 1'b0;
      s2_code_q  <= '0;
    end else begin
      s2_valid_q <= ins_valid_i;
      s2_write_q <= ins_write_i;
      s2_fill_q  <= ins_fill_i;
      s2_code_q  <= ins_code_i;
    end
  end

  assign s2_reader = s2_valid_q && (!s2_write_q || s2_fill_q);

  // forward engine, two requests in flight, done in request order
  logic [FWD_DEPTH-1:0] fwd_valid_q;
  logic [FWD_DEPTH-1:0][IDX_W-1:0] fwd_slot_q;
  logic [FWD_DEPTH-1:0] fwd_fill_q;
  logic [FWD_DEPTH-1:0][IDX_W-1:0] fwd_owner_q;

  assign fwd_done_slot = fwd_slot_q[0];

  always_comb begin
    assume (!fwd_req_ready_i || !fwd_valid_q[FWD_DEPTH-1]);
    assume (!fwd_done_i || fwd_valid_q[0]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fwd_valid_q <= '0;
      fwd_slot_q  <= '0;
      fwd_fill_q  <= '0;
      fwd_owner_q <= '0;
    end else begin
      logic [FWD_DEPTH-1:0] valid;
      logic [FWD_DEPTH-1:0][IDX_W-1:0] slot;
      logic [FWD_DEPTH-1:0] fill;
      logic [FWD_DEPTH-1:0][IDX_W-1:0] owner;
      valid = fwd_valid_q;
      slot  = fwd_slot_q;
      fill  = fwd_fill_q;
      owner = fwd_owner_q;
      if (fwd_done_i) begin
        valid = {1'b0, valid[FWD_DEPTH-1:1]};
        slot[0] = slot[1];
        fill[0] = fill[1];
        owner[0] = owner[1];
      end
      if (fwd_req_valid) begin
        if (valid[0]) begin
          valid[1] = 1'b1;
          slot[1]  = fwd_req_slot;
          fill[1]  = s2_fill_q;
          owner[1] = wr_alloc_idx;
        end else begin
          valid[0] = 1'b1;
          slot[0]  = fwd_req_slot;
          fill[0]  = s2_fill_q;
          owner[0] = wr_alloc_idx;
        end
      end
      fwd_valid_q <= valid;
      fwd_slot_q  <= slot;
      fwd_fill_q  <= fill;
      fwd_owner_q <= owner;
    end
  end

  // pins: forwards requested in earlier cycles and not yet done
  logic [DEPTH-1:0] pinned;

  always_comb begin
    pinned = '0;
    for (int place = 0; place < FWD_DEPTH; place++) begin
      if (fwd_valid_q[place]) begin
        pinned[fwd_slot_q[place]] = 1'b1;
      end
    end
  end

  // shadow entries, their arrival order and the write state of every write entry
  logic [DEPTH-1:0] rd_live_q;
  logic [DEPTH-1:0] wr_live_q;
  logic [DEPTH-1:0] wr_sent_q;
  logic [DEPTH-1:0] wr_fill_q;
  logic [DEPTH-1:0] wr_partial_q;
  logic [DEPTH-1:0] rd_fill_q;
  logic [DEPTH-1:0][IDX_W-1:0] rd_owner_q;
  logic [DEPTH-1:0][CODE_W-1:0] rd_code_q;
  logic [DEPTH-1:0][CODE_W-1:0] wr_code_q;
  logic [DEPTH-1:0][DEPTH-1:0] wr_before_wr_q;
  logic [DEPTH-1:0][DEPTH-1:0] rd_before_wr_q;

  // the youngest live write to the address in stage 2
  logic [DEPTH-1:0] s2_latest;

  always_comb begin
    for (int write = 0; write < DEPTH; write++) begin
      s2_latest[write] = wr_live_q[write] && (wr_code_q[write] == s2_code_q);
      for (int other = 0; other < DEPTH; other++) begin
        if (wr_live_q[other] && (wr_code_q[other] == s2_code_q)
            && wr_before_wr_q[write][other]) begin
          s2_latest[write] = 1'b0;
        end
      end
    end
  end

  // The check WR frees the picked write and every other check-pending write of its group,
  // less the latest write of a read in stage 2. A write left out in this way once is carried
  // by the next check WR of its group whatever stage 2 holds. A write pinned by a forward in
  // flight is carried, and its slot stays taken until the forward is done.
  logic check_pick;
  logic [DEPTH-1:0] data_pick;
  logic [CODE_W-2:0] pick_group;
  logic [DEPTH-1:0][CODE_W-2:0] entry_group;
  logic [DEPTH-1:0] kept;
  logic [DEPTH-1:0] gather;
  logic [DEPTH-1:0] left_q;

  assign check_pick = wr_pick_valid_i && wr_sent_q[wr_pick_idx_i];
  assign data_pick = wr_pick_onehot & ~wr_sent_q;
  assign kept = s2_reader ? (s2_latest & ~left_q) : '0;

  assign pick_group = group_of(wr_code_q[wr_pick_idx_i]);

  for (genvar write = 0; write < DEPTH; write++) begin : g_gather
    assign entry_group[write] = group_of(wr_code_q[write]);
    assign gather[write] = check_pick && (wr_pick_onehot[write] || (wr_live_q[write]
        && wr_sent_q[write] && (entry_group[write] == pick_group) && !kept[write]));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_live_q <= '0;
      wr_live_q <= '0;
      wr_sent_q <= '0;
      wr_fill_q <= '0;
      wr_partial_q <= '0;
      rd_fill_q <= '0;
      rd_owner_q <= '0;
      rd_code_q <= '0;
      wr_code_q <= '0;
      wr_before_wr_q <= '0;
      rd_before_wr_q <= '0;
      left_q <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (rd_data_pick && rd_pick_idx_i == IDX_W'(entry)) begin
          rd_live_q[entry] <= 1'b0;
        end
        if (gather[entry]) begin
          wr_live_q[entry] <= 1'b0;
          wr_sent_q[entry] <= 1'b0;
          left_q[entry] <= 1'b0;
        end else if (data_pick[entry]) begin
          wr_sent_q[entry] <= 1'b1;
        end else if (check_pick && wr_live_q[entry] && wr_sent_q[entry]
                     && (entry_group[entry] == pick_group)) begin
          left_q[entry] <= 1'b1;
        end
        if (fill_done_i && fill_done_slot_i == IDX_W'(entry)) begin
          wr_fill_q[entry] <= 1'b0;
        end
      end
      if (rd_alloc) begin
        rd_live_q[rd_alloc_idx]  <= 1'b1;
        rd_code_q[rd_alloc_idx]  <= s2_code_q;
        rd_fill_q[rd_alloc_idx]  <= s2_fill_q;
        rd_owner_q[rd_alloc_idx] <= wr_alloc_idx;
        for (int entry = 0; entry < DEPTH; entry++) begin
          rd_before_wr_q[rd_alloc_idx][entry] <= 1'b0;
        end
      end
      if (wr_alloc) begin
        wr_live_q[wr_alloc_idx] <= 1'b1;
        wr_sent_q[wr_alloc_idx] <= 1'b0;
        left_q[wr_alloc_idx] <= 1'b0;
        wr_fill_q[wr_alloc_idx] <= s2_fill_q;
        wr_partial_q[wr_alloc_idx] <= s2_fill_q;
        wr_code_q[wr_alloc_idx] <= s2_code_q;
        for (int entry = 0; entry < DEPTH; entry++) begin
          wr_before_wr_q[entry][wr_alloc_idx] <= (entry != int'(wr_alloc_idx));
          wr_before_wr_q[wr_alloc_idx][entry] <= 1'b0;
          rd_before_wr_q[entry][wr_alloc_idx] <= 1'b1;
        end
      end
    end
  end

  // environment: the merge step ends a fill only after its data RD or its forward
  logic [DEPTH-1:0] fill_out;

  always_comb begin
    fill_out = '0;
    for (int read = 0; read < DEPTH; read++) begin
      if (rd_live_q[read] && rd_fill_q[read]) begin
        fill_out[rd_owner_q[read]] = 1'b1;
      end
    end
    for (int place = 0; place < FWD_DEPTH; place++) begin
      if (fwd_valid_q[place] && fwd_fill_q[place]) begin
        fill_out[fwd_owner_q[place]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!fill_done_i || (wr_live_q[fill_done_slot_i] && wr_fill_q[fill_done_slot_i]
              && !fill_out[fill_done_slot_i]));
    end else begin
      assume (!fill_done_i);
    end
  end

  // hazard checks against the shadow
  logic read_early;
  logic write_early;
  logic pending_twice;

  always_comb begin
    read_early = 1'b0;
    write_early = 1'b0;
    pending_twice = 1'b0;
    for (int write = 0; write < DEPTH; write++) begin
      // a data RD waits for the check WR of every older write to its address
      if (rd_data_pick && wr_live_q[write] && (wr_code_q[write] == rd_code_q[rd_pick_idx_i])
          && !rd_before_wr_q[rd_pick_idx_i][write]) begin
        read_early = 1'b1;
      end

      // a data WR waits for every older read and for the check WR of every older write
      for (int other = 0; other < DEPTH; other++) begin
        if (data_pick[write] && wr_live_q[other] && (wr_code_q[other] == wr_code_q[write])
            && wr_before_wr_q[other][write]) begin
          write_early = 1'b1;
        end
        if (data_pick[write] && rd_live_q[other] && (rd_code_q[other] == wr_code_q[write])
            && rd_before_wr_q[other][write]) begin
          write_early = 1'b1;
        end
        if (other != write && wr_live_q[write] && wr_sent_q[write] && wr_live_q[other]
            && wr_sent_q[other] && (wr_code_q[other] == wr_code_q[write])) begin
          pending_twice = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // entries leave exactly as the shadow says
      gather_exact_a : assert (wr_valid == wr_live_q);
      reads_kept_a : assert (rd_valid == rd_live_q);
      check_pending_a : assert (wr_check == (wr_live_q & wr_sent_q));
      piece_once_a :
      assert ((32'(rd_alloc) + 32'(fwd_req_valid)) == 32'(s2_reader)
              && (32'(wr_alloc) + 32'(wb_merge)) == 32'(s2_valid_q && s2_write_q));

      // forwards and merges take the latest write, and a merge only one before its data WR
      forward_latest_a :
      assert (!fwd_req_valid || (s2_latest[fwd_req_slot] && !gather[fwd_req_slot]));
      merge_unsent_a :
      assert (!(wb_we && wb_merge) || (s2_latest[wb_slot] && !wr_sent_q[wb_slot]
              && !wr_pick_onehot[wb_slot]));

      // order on the device with two CASes per write
      read_after_check_a : assert (!read_early);
      write_after_check_a : assert (!write_early);
      pending_once_a : assert (!pending_twice);

      // a fill-pending write never issues, takes no merge and serves no forward
      fill_no_issue_a : assert (!wr_pick_valid_i || !wr_fill_q[wr_pick_idx_i]);
      fill_no_merge_a : assert (!(wb_we && wb_merge) || !wr_fill_q[wb_slot]);
      fill_no_forward_a : assert (!fwd_req_valid || !wr_fill_q[fwd_req_slot]);
      fill_pending_a : assert (u_dut.u_wr.fill_o == (wr_live_q & wr_fill_q));

      // a write that writes a word in part takes no merge, also once its fill is done
      partial_no_merge_a : assert (!(wb_we && wb_merge) || !wr_partial_q[wb_slot]);

      // stage 1 blocked every write that stage 2 may pin or merge into
      block_ahead_a :
      assert (!u_dut.u_ins.target_open || (u_dut.u_ins.latest & ~u_dut.u_ins.block_ahead_q) == '0);

      // the queue marks exactly the writes that the shadow left out
      left_marked_a : assert (u_dut.u_wr.left_o == left_q);
    end
  end

  // reach of the cases above within the depth of the bounded check
  logic [DEPTH-1:0] group_pending;

  for (genvar write = 0; write < DEPTH; write++) begin : g_group_pending
    assign group_pending[write] = check_pick && !wr_pick_onehot[write] && wr_live_q[write]
        && wr_sent_q[write] && (entry_group[write] == pick_group);
  end

  logic [DEPTH-1:0] held_on_pending;

  for (genvar read = 0; read < DEPTH; read++) begin : g_held
    assign held_on_pending[read] = u_dut.rd_hold[read] && wr_sent_q[u_dut.rd_hold_idx[read]];
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      gather_two_c : cover ($countones(gather) >= 2);
      gather_kept_c : cover ((group_pending & kept) != '0);
      left_carried_c : cover ((gather & left_q) != '0);
      left_held_c : cover ((group_pending & s2_latest & left_q) != '0 && s2_reader);
      gather_pinned_c : cover ((group_pending & pinned) != '0);
      forward_pending_c : cover (fwd_req_valid && wr_sent_q[fwd_req_slot]);
      merge_refused_c :
      cover (s2_valid_q && s2_write_q && wr_alloc && ((s2_latest & wr_sent_q) != '0));
      held_pending_c : cover (held_on_pending != '0);
      fill_device_c : cover (rd_data_pick && rd_fill_q[rd_pick_idx_i]);
      fill_forward_c : cover (fwd_req_valid && s2_fill_q);
      fill_done_c : cover (fill_done_i);
    end
  end

endmodule
