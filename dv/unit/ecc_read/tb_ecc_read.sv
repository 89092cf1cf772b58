// The read side of inline ECC as the channel connects it: the ECC cache with its slot glue,
// the phy interface and the ECC counters.
module tb_ecc_read
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // settings
    input logic       ecc_en,
    input logic [1:0] ratio,
    input logic [5:0] rl,
    input logic [5:0] wl,
    input logic       flush,
    input logic       snapshot,
    input logic       counter_clear,

    // command slots
    input  logic [1:0]                 slot_valid,
    input  logic [1:0][           3:0] slot_cmd,
    input  logic [1:0][    BANK_W-1:0] slot_bank,
    input  logic [1:0][     ROW_W-1:0] slot_row,
    input  logic [1:0][     COL_W-1:0] slot_col,
    input  logic [1:0][    PORT_W-1:0] slot_port,
    input  logic [1:0][    PTAG_W-1:0] slot_ptag,
    input  logic [1:0][  RB_IDX_W-1:0] slot_rb_line,
    input  logic [1:0]                 slot_check,
    input  logic [1:0]                 slot_fill,
    input  logic [1:0]                 slot_hit,
    input  logic [1:0][ECC_LINE_W-1:0] slot_line,
    input  logic [1:0][ ECC_WORDS-1:0] slot_need,
    input  logic [   PIECE_BYTES-1:0]  check_wr_enable,
    input  logic [       PIECE_W-1:0]  check_wr_data,
    output logic                       check_wr_ready,

    // cache allocation of the check rd of the cycle
    output logic                  alloc_valid,
    output logic [ECC_LINE_W-1:0] alloc_line,
    output logic                  alloc_ready,

    // phy read data
    input logic                  phy_rddata_valid,
    input logic [PHY_DATA_W-1:0] phy_rddata,

    // return line
    output logic                  fill_valid,
    output logic [    PORT_W-1:0] fill_port,
    output logic [    PTAG_W-1:0] fill_ptag,
    output logic [  RB_IDX_W-1:0] fill_rb_line,
    output logic                  fill_merge,
    output logic [   PIECE_W-1:0] fill_data,
    output logic                  fill_error,
    output logic [ ECC_WORDS-1:0] fill_bad,
    output logic                  mrr_valid,

    // events and counters
    output logic [     ECC_COUNT_W-1:0] event_corrected,
    output logic [     ECC_COUNT_W-1:0] event_uncorrectable,
    output logic                        event_log,
    output logic [           ROW_W-1:0] log_row,
    output logic [          BANK_W-1:0] log_bank,
    output logic [           COL_W-1:0] log_col,
    output logic [  ECC_WORD_IDX_W-1:0] log_word,
    output logic [  ECC_SYNDROME_W-1:0] log_syndrome,
    output logic                        log_uncorrectable,
    output logic                        log_fill,
    output logic [                31:0] cnt_corrected,
    output logic [                31:0] cnt_uncorrectable,
    output logic [                31:0] cnt_check_rds,
    output logic [                31:0] cnt_cache_hits,
    output logic [                31:0] cnt_check_wrs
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

  timing_set_t tset;
  slot_cmd_t [1:0] slot;
  ecc_slot_t [1:0] ecc_slot;
  ecc_slot_t [1:0] ecc_slot_phy;
  ecc_wr_t check_wr;
  ecc_alloc_t alloc;
  rb_owner_t owner;
  ecc_event_t ecc_event;
  ecc_counters_t counters;

  logic ecc_retire;
  logic ecc_fill;
  logic [PIECE_W-1:0] ecc_fill_data;
  logic ecc_update;
  ecc_group_t ecc_update_group;
  ecc_wr_t ecc_update_wr;
  logic ecc_read;
  logic [ECC_LINE_W-1:0] ecc_line;
  logic [ECC_WORD_IDX_W-1:0] ecc_read_word;
  logic [ECC_WORD_W-1:0] ecc_check;

  always_comb begin
    tset = '0;
    tset.ratio = ratio_e'(ratio);
    tset.rl = rl;
    tset.wl = wl;
    slot = '0;
    ecc_slot = '0;
    for (int k = 0; k < 2; k++) begin
      slot[k].cmd.valid = slot_valid[k];
      slot[k].cmd.cmd = cmd_e'(slot_cmd[k]);
      slot[k].cmd.bg = slot_bank[k][BANK_W-1-:BG_W];
      slot[k].cmd.ba = slot_bank[k][BA_W-1:0];
      slot[k].cmd.row = slot_row[k];
      slot[k].cmd.col = slot_col[k];
      slot[k].owner = '{port: slot_port[k], ptag: slot_ptag[k], line: slot_rb_line[k]};
      ecc_slot[k] = '{
          check: slot_check[k],
          fill: slot_fill[k],
          hit: slot_hit[k],
          line: slot_line[k],
          need: slot_need[k]
      };
    end
    check_wr = '{enable: check_wr_enable, data: check_wr_data};
  end

  ydm_ecc_read u_ecc_read (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (ecc_en),
      .flush_i       (flush),
      .lookup_group_i('0),
      .lookup_hit_o  (),
      .lookup_line_o (),
      .alloc_ready_o (alloc_ready),
      .alloc_o       (alloc),
      .alloc_prev_o  (),
      .evict_o       (),
      .evict_line_o  (),
      .keep_i        (1'b0),
      .keep_line_i   ('0),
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
      .check_o       (ecc_check)
  );

  assign alloc_valid = alloc.valid;
  assign alloc_line  = alloc.line;

  ydm_phy_if u_phy_if (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .phy_cfg_i         ('0),
      .tset_i            (tset),
      .slot_i            (slot),
      .ecc_en_i          (ecc_en),
      .ecc_slot_i        (ecc_slot_phy),
      .ecc_wr_i          (check_wr),
      .ecc_wr_ready_o    (check_wr_ready),
      .phy_cmd_o         (),
      .wd_start_o        (),
      .phy_rddata_valid_i(phy_rddata_valid),
      .phy_rddata_i      (phy_rddata),
      .rd_fill_valid_o   (fill_valid),
      .rd_fill_owner_o   (owner),
      .rd_fill_merge_o   (fill_merge),
      // the copies are checked against the valid inside the interface
      /* verilator lint_off PINCONNECTEMPTY */
      .rd_fill_select_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .rd_fill_data_o    (fill_data),
      .rd_fill_error_o   (fill_error),
      .rd_fill_poison_o  (fill_bad),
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
      .mrr_data_o        (),
      .seq_busy_i        (1'b0),
      .power_i           (PWR_ACTIVE),
      .bank_open_i       ('0),
      .timing_idle_i     (1'b1),
      .refresh_limit_i   (1'b0),
      .phy_upd_req_i     (1'b0),
      .phy_upd_ack_o     (),
      .phy_retrain_req_i (1'b0),
      .phy_retrain_ack_o (),
      .upd_hold_o        (),
      .upd_pending_o     (),
      .upd_prea_o        (),
      .rd_expect_o       (),
      .idle_o            ()
  );

  assign fill_port    = owner.port;
  assign fill_ptag    = owner.ptag;
  assign fill_rb_line = owner.line;

  ydm_ecc_counters u_counters (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .snapshot_i(snapshot),
      .clear_i   (counter_clear),
      .event_i   (ecc_event),
      .counters_o(counters)
  );

  assign event_corrected     = ecc_event.corrected;
  assign event_uncorrectable = ecc_event.uncorrectable;
  assign event_log           = ecc_event.log;
  assign log_row             = ecc_event.entry.addr.row;
  assign log_bank            = {ecc_event.entry.addr.bg, ecc_event.entry.addr.ba};
  assign log_col             = ecc_event.entry.addr.col;
  assign log_word            = ecc_event.entry.word;
  assign log_syndrome        = ecc_event.entry.syndrome;
  assign log_uncorrectable   = ecc_event.entry.uncorrectable;
  assign log_fill            = ecc_event.entry.fill;
  assign cnt_corrected       = counters.corrected;
  assign cnt_uncorrectable   = counters.uncorrectable;
  assign cnt_check_rds       = counters.check_rds;
  assign cnt_cache_hits      = counters.cache_hits;
  assign cnt_check_wrs       = counters.check_wrs;

endmodule
