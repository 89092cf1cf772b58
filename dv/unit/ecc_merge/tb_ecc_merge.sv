// Partial-word datapath of one channel as the channel connects it: the return buffer with its
// fill reserve, the write data buffer with its forward engine, and the merge step.
module tb_ecc_merge
  import ydm_pkg::*;
  import ydm_ecc_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 3,
    parameter int unsigned WRQ_DEPTH = 24,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    // settings
    input logic                    ecc_en,
    input logic [FILL_LINES_W-1:0] fill_lines,

    // write insertion
    input logic [NUM_PORTS-1:0][    PIECE_W-1:0] wr_data,
    input logic [NUM_PORTS-1:0][PIECE_BYTES-1:0] wr_strb,
    input logic                                  ins_s1_valid,
    input logic [           PORT_W-1:0]          ins_s1_port,
    input logic                                  wb_we,
    input logic [            WRQ_W-1:0]          wb_slot,

    // write commands and their data at the phy
    input  logic                  wr_cmd_valid,
    input  logic [     WRQ_W-1:0] wr_cmd_slot,
    input  logic                  wd_start,
    output logic                  phy_wrdata_valid,
    output logic [PHY_DATA_W-1:0] phy_wrdata,
    output logic [PHY_MASK_W-1:0] phy_wrmask,

    // return buffer lines
    input  logic                rb_alloc,
    input  logic [  PORT_W-1:0] rb_alloc_port,
    output logic                rb_line_ok,
    output logic [RB_IDX_W-1:0] rb_free_line,
    input  logic                reserve_alloc,
    output logic                reserve_ok,
    output logic [RB_IDX_W-1:0] reserve_line,

    // dram data after decode
    input logic                 rd_fill_valid,
    input logic [   PORT_W-1:0] rd_fill_port,
    input logic [   PTAG_W-1:0] rd_fill_ptag,
    input logic [ RB_IDX_W-1:0] rd_fill_line,
    input logic [  PIECE_W-1:0] rd_fill_data,
    input logic                 rd_fill_error,
    input logic [ECC_WORDS-1:0] rd_fill_poison,

    // forwards
    input  logic                 fwd_req_valid,
    input  logic [    WRQ_W-1:0] fwd_req_slot,
    input  logic [   PORT_W-1:0] fwd_req_port,
    input  logic [   PTAG_W-1:0] fwd_req_ptag,
    input  logic [ RB_IDX_W-1:0] fwd_req_line,
    input  logic [ECC_WORDS-1:0] fwd_req_need,
    output logic                 fwd_req_ready,
    output logic                 fwd_done,
    output logic [    WRQ_W-1:0] fwd_done_slot,

    // lines to the ports
    output logic                                fill_valid,
    output logic [   PORT_W-1:0]                fill_port,
    output logic [   PTAG_W-1:0]                fill_ptag,
    output logic [ RB_IDX_W-1:0]                fill_line,
    output logic [  PIECE_W-1:0]                fill_data,
    output logic                                fill_error,
    input  logic [NUM_PORTS-1:0]                rd_req,
    input  logic [NUM_PORTS-1:0][RB_IDX_W-1:0]  rd_line,
    output logic [NUM_PORTS-1:0]                rd_gnt,
    output logic [NUM_PORTS-1:0]                rd_valid,
    output logic [  PIECE_W-1:0]                rd_data,
    input  logic [NUM_PORTS-1:0]                free,
    input  logic [NUM_PORTS-1:0][RB_IDX_W-1:0]  free_line,

    // merge step
    output logic                                 hole,
    output logic                                 check_valid,
    output logic [            WRQ_W-1:0]         check_slot,
    output logic [ECC_PIECE_CHECK_W-1:0]         check,
    output logic [        ECC_WORDS-1:0]         check_words,
    output logic [        ECC_WORDS-1:0]         check_poison,
    output logic                                 done,
    output logic [            WRQ_W-1:0]         done_slot,
    output logic [WRQ_DEPTH-1:0][ECC_WORDS-1:0]  poison
);

  // The reset seen by the units stays low until the test has driven it low once, so no check
  // runs on the random state before the first reset.
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign rst_n = rst_ni && reset_seen;

  timing_set_t tset;
  port_cfg_t [MAX_PORTS-1:0] port_cfg;
  slot_cmd_t [1:0] slot;
  wr_line_t [NUM_PORTS-1:0] wr_line;
  rb_owner_t rd_fill_owner;
  logic rd_fill_merge;
  rb_owner_t fwd_req_owner;
  rb_owner_t fill_owner;

  logic fwd_fill_valid;
  rb_owner_t fwd_fill_owner;
  logic [PIECE_W-1:0] fwd_fill_data;
  logic [ECC_WORDS-1:0] fwd_fill_poison;
  logic fwd_fill_ready;

  logic merge_fill_valid;
  rb_owner_t merge_fill;
  logic [ECC_WORDS-1:0] merge_fill_poison;
  logic line_rd_req;
  logic [RB_IDX_W-1:0] line_rd_line;
  logic line_rd_gnt;
  logic slot_rd_req;
  logic [WRQ_W-1:0] slot_rd_slot;
  logic slot_rd_gnt;
  wr_line_t slot_rd_data;
  logic slot_wr_req;
  logic [WRQ_W-1:0] slot_wr_slot;
  wr_line_t slot_wr_line;
  logic slot_wr_gnt;

  always_comb begin
    tset = '0;
    tset.ratio = RATIO_16;
    port_cfg = '0;
    slot = '0;
    slot[0].cmd.valid = wr_cmd_valid;
    slot[0].cmd.cmd = CMD_WR;
    slot[0].slot = WRQ_IDX_W'(wr_cmd_slot);
    for (int p = 0; p < NUM_PORTS; p++) begin
      wr_line[p].data = wr_data[p];
      wr_line[p].strb = wr_strb[p];
    end
  end

  assign rd_fill_owner = '{port: rd_fill_port, ptag: rd_fill_ptag, line: rd_fill_line};

  // the fill bit that the in-order fifo carries, from the reserve as programmed
  always_comb begin
    int unsigned reserve;
    reserve = (fill_lines == '0) ? 1 : 32'(fill_lines);
    rd_fill_merge = ecc_en && (32'(rd_fill_line) >= RB_DEPTH - reserve);
  end
  assign fwd_req_owner = '{port: fwd_req_port, ptag: fwd_req_ptag, line: fwd_req_line};
  assign fill_port = fill_owner.port;
  assign fill_ptag = fill_owner.ptag;
  assign fill_line = fill_owner.line;

  ydm_wrdata #(
      .NUM_PORTS(NUM_PORTS),
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_wrdata (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .tset_i            (tset),
      .wr_line_i         (wr_line),
      .ins_s1_valid_i    (ins_s1_valid),
      .ins_s1_port_i     (ins_s1_port),
      .ins_s1_zero_i     (1'b0),
      .wb_we_i           (wb_we),
      .wb_slot_i         (wb_slot),
      .slot_i            (slot),
      .ecc_en_i          (ecc_en),
      .ecc_slot_i        ('0),
      .ecc_wr_i          ('0),
      // the staging line feeds the check byte store, which is not here
      /* verilator lint_off PINCONNECTEMPTY */
      .stage_line_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .wd_start_i        (wd_start),
      .phy_wrdata_valid_o(phy_wrdata_valid),
      .phy_wrdata_o      (phy_wrdata),
      .phy_wrmask_o      (phy_wrmask),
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
      .merge_rd_req_i    (slot_rd_req),
      .merge_rd_slot_i   (slot_rd_slot),
      .merge_rd_gnt_o    (slot_rd_gnt),
      .merge_rd_data_o   (slot_rd_data),
      .merge_wr_req_i    (slot_wr_req),
      .merge_wr_slot_i   (slot_wr_slot),
      .merge_wr_line_i   (slot_wr_line),
      .merge_wr_gnt_o    (slot_wr_gnt)
  );

  ydm_rdret #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rdret (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .port_cfg_i         (port_cfg),
      .ecc_en_i           (ecc_en),
      .fill_lines_i       (fill_lines),
      .rb_alloc_i         (rb_alloc),
      .rb_alloc_port_i    (rb_alloc_port),
      .rb_line_ok_o       (rb_line_ok),
      .rb_free_line_o     (rb_free_line),
      // quotas are not set here
      /* verilator lint_off PINCONNECTEMPTY */
      .rb_quota_ok_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .reserve_alloc_i    (reserve_alloc),
      .reserve_ok_o       (reserve_ok),
      .reserve_line_o     (reserve_line),
      .rd_fill_valid_i    (rd_fill_valid),
      .rd_fill_owner_i    (rd_fill_owner),
      .rd_fill_merge_i    (rd_fill_merge),
      .rd_fill_select_i   ({RB_FILL_COPIES{rd_fill_valid}}),
      .rd_fill_data_i     (rd_fill_data),
      .rd_fill_error_i    (rd_fill_error),
      .rd_fill_poison_i   (rd_fill_poison),
      .fwd_fill_valid_i   (fwd_fill_valid),
      .fwd_fill_owner_i   (fwd_fill_owner),
      .fwd_fill_data_i    (fwd_fill_data),
      .fwd_fill_poison_i  (fwd_fill_poison),
      .fwd_fill_ready_o   (fwd_fill_ready),
      .fill_valid_o       (fill_valid),
      .fill_o             (fill_owner),
      .fill_data_o        (fill_data),
      .fill_error_o       (fill_error),
      .merge_fill_valid_o (merge_fill_valid),
      .merge_fill_o       (merge_fill),
      .merge_fill_poison_o(merge_fill_poison),
      .merge_rd_req_i     (line_rd_req),
      .merge_rd_line_i    (line_rd_line),
      .merge_rd_gnt_o     (line_rd_gnt),
      .rd_req_i           (rd_req),
      .rd_line_i          (rd_line),
      .rd_gnt_o           (rd_gnt),
      .rd_valid_o         (rd_valid),
      .rd_data_o          (rd_data),
      .free_i             (free),
      .free_line_i        (free_line)
  );

  ydm_ecc_merge #(
      .WRQ_DEPTH(WRQ_DEPTH)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .enable_i      (ecc_en),
      .fill_valid_i  (merge_fill_valid),
      .fill_i        (merge_fill),
      .fill_poison_i (merge_fill_poison),
      .line_rd_req_o (line_rd_req),
      .line_rd_line_o(line_rd_line),
      .line_rd_gnt_i (line_rd_gnt),
      .line_rd_data_i(rd_data),
      .slot_rd_req_o (slot_rd_req),
      .slot_rd_slot_o(slot_rd_slot),
      .slot_rd_gnt_i (slot_rd_gnt),
      .slot_rd_data_i(slot_rd_data),
      .slot_wr_req_o (slot_wr_req),
      .slot_wr_slot_o(slot_wr_slot),
      .slot_wr_line_o(slot_wr_line),
      .slot_wr_gnt_i (slot_wr_gnt),
      .hole_o        (hole),
      .wb_we_i       (wb_we),
      .wb_slot_i     (wb_slot),
      .check_valid_o (check_valid),
      .check_slot_o  (check_slot),
      .check_o       (check),
      .check_words_o (check_words),
      .check_poison_o(check_poison),
      .poison_o      (poison),
      .done_o        (done),
      .done_slot_o   (done_slot)
  );

endmodule
