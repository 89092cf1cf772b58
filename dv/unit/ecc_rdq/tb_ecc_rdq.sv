// The read queue with its ECC cache as the channel connects them. The scheduler is played by
// the test through the picks, and a pick reaches the command slots one cycle later.
module tb_ecc_rdq
  import ydm_pkg::*;
#(
    parameter int unsigned RDQ_DEPTH = 8,
    parameter int unsigned WRQ_DEPTH = 4,
    localparam int unsigned RDQ_W = $clog2(RDQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ecc_en,
    input logic [11:0] age_cap,

    // read pieces into insertion stage 1
    input logic                   ins_valid,
    input logic [     BANK_W-1:0] ins_bank,
    input logic [      ROW_W-1:0] ins_row,
    input logic [      COL_W-1:0] ins_col,
    input logic [PIECE_BYTES-1:0] ins_need,

    // picks, shown on the slots in the next cycle
    input logic             pick_valid,
    input logic [RDQ_W-1:0] pick_idx,
    input logic             pick_check,

    // head of the in-order fifo
    input logic                  retire,
    input logic                  retire_check,
    input logic [ECC_LINE_W-1:0] retire_line,

    // queue state
    output logic       [RDQ_DEPTH-1:0]                 rd_valid,
    output logic       [RDQ_DEPTH-1:0]                 rd_ready,
    output dram_addr_t [RDQ_DEPTH-1:0]                 rd_addr,
    output logic       [RDQ_DEPTH-1:0]                 rd_checked,
    output logic       [RDQ_DEPTH-1:0][ECC_LINE_W-1:0] rd_line,
    output logic       [RDQ_DEPTH-1:0]                 rd_own_check,
    output logic       [RDQ_DEPTH-1:0][ ECC_WORDS-1:0] rd_need,
    output logic       [    RDQ_W:0]                   rd_count,

    // cache
    output logic                  alloc_ready,
    output logic                  alloc_valid,
    output logic [ECC_LINE_W-1:0] alloc_line,
    output logic                  evict,
    output logic [ECC_LINE_W-1:0] evict_line,
    output logic                  slot_rd,
    output logic                  slot_check,
    output logic [ECC_LINE_W-1:0] slot_line,
    output logic [     COL_W-1:0] slot_col
);

  // The reset seen by the units stays low until the test has driven it low
  // once, so no check runs on the random state before the first reset.
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign rst_n = rst_ni && reset_seen;

  sched_cfg_t sched_cfg;
  ins_req_t ins;
  slot_cmd_t [1:0] slot;
  ecc_slot_t [1:0] ecc_slot;
  ecc_group_t lookup_group;
  logic lookup_hit;
  logic [ECC_LINE_W-1:0] lookup_line;
  ecc_alloc_t alloc;
  ecc_alloc_t alloc_prev;
  logic keep;
  logic [ECC_LINE_W-1:0] keep_line;

  always_comb begin
    sched_cfg = '0;
    sched_cfg.age_cap = age_cap;
    ins = '0;
    ins.addr = '{row: ins_row, bg: ins_bank[BANK_W-1-:BG_W], ba: ins_bank[BA_W-1:0], col: ins_col};
    ins.mask = ins_need;
  end

  // scheduler stand-in, the slot register
  logic pick_q;
  logic pick_check_q;
  dram_addr_t pick_addr_q;
  logic [ECC_LINE_W-1:0] pick_line_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= 1'b0;
      pick_check_q <= 1'b0;
      pick_addr_q <= '0;
      pick_line_q <= '0;
    end else begin
      pick_q <= pick_valid;
      pick_check_q <= pick_check;
      pick_addr_q <= rd_addr[pick_idx];
      pick_line_q <= rd_line[pick_idx];
    end
  end

  always_comb begin
    slot = '0;
    ecc_slot = '0;
    slot[0].cmd.valid = pick_q;
    slot[0].cmd.cmd = CMD_RD;
    slot[0].cmd.bg = pick_addr_q.bg;
    slot[0].cmd.ba = pick_addr_q.ba;
    slot[0].cmd.row = pick_addr_q.row;
    slot[0].cmd.col = pick_check_q ? {{ECC_COLHI_W{1'b1}}, pick_addr_q.col[COL_W-1-:ECC_COLHI_W]}
        : pick_addr_q.col;
    ecc_slot[0].check = pick_q && pick_check_q;
    ecc_slot[0].line = pick_check_q ? '0 : pick_line_q;
  end

  assign slot_rd = pick_q;
  assign slot_check = ecc_slot[0].check;
  assign slot_col = slot[0].cmd.col;

  /* verilator lint_off PINCONNECTEMPTY */
  ydm_txq #(
      .RDQ_DEPTH(RDQ_DEPTH),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_txq (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .age_stop_i     (1'b0),
      .sched_cfg_i    (sched_cfg),
      .ins_valid_i    (ins_valid),
      .ins_i          (ins),
      .ins_fill_i     (1'b0),
      .ins_need_i     (ins.mask),
      .rdq_ok_o       (),
      .wrq_ok_o       (),
      .bank_open_i    ('0),
      .bank_row_i     ('0),
      .slot_i         (slot),
      .rd_pick_valid_i(pick_valid),
      .rd_pick_idx_i  (pick_idx),
      .rd_pick_check_i(pick_check),
      .wr_pick_valid_i(1'b0),
      .wr_pick_idx_i  ('0),
      .rd_valid_o     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_hit_o       (),
      .rd_urgent_o    (),
      .rd_addr_o      (rd_addr),
      .rd_owner_o     (),
      .rd_seq_o       (),
      .rd_older_o     (),
      .wr_valid_o     (),
      .wr_ready_o     (),
      .wr_hit_o       (),
      .wr_urgent_o    (),
      .wr_held_on_o   (),
      .wr_addr_o      (),
      .wr_seq_o       (),
      .wr_older_o     (),
      .wr_cas_block_o (),
      .rd_count_o     (rd_count),
      .wr_count_o     (),
      .ins_s1_valid_o (),
      .ins_s1_port_o  (),
      .wb_we_o        (),
      .wb_slot_o      (),
      .fwd_req_valid_o(),
      .fwd_req_slot_o (),
      .fwd_req_owner_o(),
      .fwd_req_need_o (),
      .fwd_req_ready_i(1'b1),
      .fwd_done_i     (1'b0),
      .fwd_done_slot_i('0),
      .fill_done_i    (1'b0),
      .fill_done_slot_i('0),
      .rd_fill_o      (),
      .ecc_en_i       (ecc_en),
      .ecc_group_o    (lookup_group),
      .ecc_hit_i      (lookup_hit),
      .ecc_line_i     (lookup_line),
      .ecc_free_i     (alloc_ready),
      .ecc_alloc_i    (alloc),
      .ecc_prev_i     (alloc_prev),
      .ecc_evict_i    (evict),
      .ecc_victim_i   (evict_line),
      .rd_checked_o   (rd_checked),
      .rd_ecc_line_o  (rd_line),
      .rd_own_check_o (rd_own_check),
      .rd_need_o      (rd_need),
      .ecc_keep_o     (keep),
      .ecc_keep_line_o(keep_line)
  );

  ydm_ecc_read u_ecc_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (ecc_en),
      .flush_i       (1'b0),
      .lookup_group_i(lookup_group),
      .lookup_hit_o  (lookup_hit),
      .lookup_line_o (lookup_line),
      .alloc_ready_o (alloc_ready),
      .alloc_o       (alloc),
      .alloc_prev_o  (alloc_prev),
      .evict_o       (evict),
      .evict_line_o  (evict_line),
      .keep_i        (keep),
      .keep_line_i   (keep_line),
      .slot_i        (slot),
      .ecc_slot_i    (ecc_slot),
      .ecc_slot_o    (),
      .retire_i      (retire),
      .fill_i        (retire && retire_check),
      .fill_data_i   ('0),
      .update_i      (1'b0),
      .update_group_i('0),
      .update_wr_i   ('0),
      .read_i        (1'b0),
      .line_i        (retire_line),
      .read_word_i   ('0),
      .check_o       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign alloc_valid = alloc.valid;
  assign alloc_line  = alloc.line;
  assign slot_line   = ecc_slot[0].line;

endmodule
