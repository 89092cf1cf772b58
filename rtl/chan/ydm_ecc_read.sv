`include "ydm_assert.svh"

module ydm_ecc_read
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic flush_i,

    // insertion stage 1 and the read queue's line broadcasts
    input  ecc_group_t                  lookup_group_i,
    output logic                        lookup_hit_o,
    output logic       [ECC_LINE_W-1:0] lookup_line_o,
    output logic                        alloc_ready_o,
    output ecc_alloc_t                  alloc_o,
    output ecc_alloc_t                  alloc_prev_o,
    output logic                        evict_o,
    output logic       [ECC_LINE_W-1:0] evict_line_o,
    input  logic                        keep_i,
    input  logic       [ECC_LINE_W-1:0] keep_line_i,

    // command slots, and their ecc side with the line of a check rd filled in
    input  slot_cmd_t [1:0] slot_i,
    input  ecc_slot_t [1:0] ecc_slot_i,
    output ecc_slot_t [1:0] ecc_slot_o,

    // head of the phy interface's in-order fifo
    input  logic                            retire_i,
    input  logic                            fill_i,
    input  logic       [       PIECE_W-1:0] fill_data_i,
    input  logic                            update_i,
    input  ecc_group_t                      update_group_i,
    input  ecc_wr_t                         update_wr_i,
    input  logic                            read_i,
    input  logic       [    ECC_LINE_W-1:0] line_i,
    input  logic       [ECC_WORD_IDX_W-1:0] read_word_i,
    output logic       [    ECC_WORD_W-1:0] check_o
);

  // the rd of the cycle, at most one
  logic rd_slot;
  logic rd_valid;
  logic check_rd;
  logic data_rd;
  dram_addr_t rd_addr;

  assign rd_slot = !(slot_i[0].cmd.valid && (slot_i[0].cmd.cmd == CMD_RD));
  assign rd_valid = enable_i && slot_i[rd_slot].cmd.valid && (slot_i[rd_slot].cmd.cmd == CMD_RD);
  assign check_rd = rd_valid && ecc_slot_i[rd_slot].check;
  assign data_rd = rd_valid && !ecc_slot_i[rd_slot].check;
  assign rd_addr = '{
          row: slot_i[rd_slot].cmd.row,
          bg: slot_i[rd_slot].cmd.bg,
          ba: slot_i[rd_slot].cmd.ba,
          col: slot_i[rd_slot].cmd.col
      };

  // a check rd fills the line that the cache gives it in its issue cycle
  always_comb begin
    ecc_slot_o = ecc_slot_i;
    for (int k = 0; k < 2; k++) begin
      if (check_rd && (rd_slot == 1'(k))) begin
        ecc_slot_o[k].line = alloc_o.line;
      end
    end
  end

  ydm_ecc_cache #(
      .MAX_READS(PHY_ORDER_DEPTH)
  ) u_cache (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .lookup_group_i  (lookup_group_i),
      .lookup_hit_o    (lookup_hit_o),
      .lookup_line_o   (lookup_line_o),
      .alloc_ready_o   (alloc_ready_o),
      .check_rd_i      (check_rd),
      .check_rd_group_i(ecc_check_group_of(rd_addr)),
      .data_rd_i       (data_rd),
      .data_rd_group_i (ecc_group_of(rd_addr)),
      .data_rd_line_i  (ecc_slot_i[rd_slot].line),
      .alloc_o         (alloc_o),
      .alloc_prev_o    (alloc_prev_o),
      .evict_o         (evict_o),
      .evict_line_o    (evict_line_o),
      .keep_i          (keep_i),
      .keep_line_i     (keep_line_i),
      .retire_i        (retire_i),
      .retire_line_i   (line_i),
      .fill_i          (fill_i),
      .fill_line_i     (line_i),
      .fill_word_en_i  ({ECC_WORDS{1'b1}}),
      .fill_data_i     (fill_data_i),
      .update_i        (update_i),
      .update_group_i  (update_group_i),
      .update_mask_i   (update_wr_i.enable),
      .update_data_i   (update_wr_i.data),
      .read_i          (read_i),
      .read_line_i     (line_i),
      .read_word_i     (read_word_i),
      .read_data_o     (check_o)
  );

  // checks
  `YDM_ASSERT(
      one_rd_a,
      !(slot_i[0].cmd.valid && (slot_i[0].cmd.cmd == CMD_RD) && slot_i[1].cmd.valid && (slot_i[1].cmd.cmd == CMD_RD)))
  `YDM_ASSERT(off_idle_a, !enable_i |-> !retire_i && !fill_i && !update_i && !read_i)
  `YDM_ASSERT(check_rd_column_a, check_rd |-> (rd_addr.col[COL_W-1-:ECC_COLHI_W] == '1))
  `YDM_ASSERT(data_rd_column_a, data_rd |-> (rd_addr.col[COL_W-1-:ECC_COLHI_W] != '1))

endmodule
