`include "ydm_assert.svh"

// The cache with the two insertion stages around it, and a free-standing window
// resolver driven directly by the testbench.
module tb_ecc_cache
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // insertion stages
    input  logic                        ins_valid_i,
    input  ecc_group_t                  ins_group_i,
    output logic                        s1_hit_o,
    output logic       [ECC_LINE_W-1:0] s1_line_o,
    output logic                        s2_valid_o,
    output ecc_group_t                  s2_group_o,
    output logic                        s2_hit_o,
    output logic       [ECC_LINE_W-1:0] s2_line_o,

    // reads on the command slots
    output logic                        alloc_ready_o,
    input  logic                        check_rd_i,
    input  ecc_group_t                  check_rd_group_i,
    input  logic                        data_rd_i,
    input  ecc_group_t                  data_rd_group_i,
    input  logic       [ECC_LINE_W-1:0] data_rd_line_i,
    output ecc_alloc_t                  alloc_o,
    output ecc_alloc_t                  alloc_prev_o,
    output logic                        evict_o,
    output logic       [ECC_LINE_W-1:0] evict_line_o,
    input  logic                        keep_i,
    input  logic       [ECC_LINE_W-1:0] keep_line_i,

    // fifo head
    input  logic                            retire_i,
    input  logic       [    ECC_LINE_W-1:0] retire_line_i,
    input  logic                            fill_i,
    input  logic       [    ECC_LINE_W-1:0] fill_line_i,
    input  logic       [     ECC_WORDS-1:0] fill_word_en_i,
    input  logic       [       PIECE_W-1:0] fill_data_i,
    input  logic                            update_i,
    input  ecc_group_t                      update_group_i,
    input  logic       [   PIECE_BYTES-1:0] update_mask_i,
    input  logic       [       PIECE_W-1:0] update_data_i,
    input  logic                            read_i,
    input  logic       [    ECC_LINE_W-1:0] read_line_i,
    input  logic       [ECC_WORD_IDX_W-1:0] read_word_i,
    output logic       [    ECC_WORD_W-1:0] read_data_o,

    // free-standing resolver
    input  ecc_group_t                  w_group_i,
    input  logic                        w_hit_i,
    input  logic       [ECC_LINE_W-1:0] w_line_i,
    input  ecc_alloc_t                  w_alloc_prev_i,
    input  ecc_alloc_t                  w_alloc_i,
    output logic                        w_hit_o,
    output logic       [ECC_LINE_W-1:0] w_line_o
);

  // Hold the harness in reset until the first falling clock edge. Verilator may see a rising
  // edge at time zero from the random initial clock, before cocotb can drive the reset.
  /* verilator lint_off PROCASSINIT */
  logic armed = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_armed_n;

  always @(negedge clk_i) armed <= 1'b1;

  assign rst_armed_n = rst_ni && armed;

  logic s2_valid_q;
  ecc_group_t s2_group_q;
  logic s2_hit_q;
  logic [ECC_LINE_W-1:0] s2_line_q;

  ydm_ecc_cache u_cache (
      .clk_i           (clk_i),
      .rst_ni          (rst_armed_n),
      .flush_i         (flush_i),
      .lookup_group_i  (ins_group_i),
      .lookup_hit_o    (s1_hit_o),
      .lookup_line_o   (s1_line_o),
      .alloc_ready_o   (alloc_ready_o),
      .check_rd_i      (check_rd_i),
      .check_rd_group_i(check_rd_group_i),
      .data_rd_i       (data_rd_i),
      .data_rd_group_i (data_rd_group_i),
      .data_rd_line_i  (data_rd_line_i),
      .alloc_o         (alloc_o),
      .alloc_prev_o    (alloc_prev_o),
      .evict_o         (evict_o),
      .evict_line_o    (evict_line_o),
      .keep_i          (keep_i),
      .keep_line_i     (keep_line_i),
      .retire_i        (retire_i),
      .retire_line_i   (retire_line_i),
      .fill_i          (fill_i),
      .fill_line_i     (fill_line_i),
      .fill_word_en_i  (fill_word_en_i),
      .fill_data_i     (fill_data_i),
      .update_i        (update_i),
      .update_group_i  (update_group_i),
      .update_mask_i   (update_mask_i),
      .update_data_i   (update_data_i),
      .read_i          (read_i),
      .read_line_i     (read_line_i),
      .read_word_i     (read_word_i),
      .read_data_o     (read_data_o)
  );

  always_ff @(posedge clk_i or negedge rst_armed_n) begin
    if (!rst_armed_n) begin
      s2_valid_q <= 1'b0;
      s2_group_q <= '0;
      s2_hit_q   <= 1'b0;
      s2_line_q  <= '0;
    end else begin
      s2_valid_q <= ins_valid_i;
      s2_group_q <= ins_group_i;
      s2_hit_q   <= s1_hit_o;
      s2_line_q  <= s1_line_o;
    end
  end

  ydm_ecc_cache_window u_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_armed_n),
      .group_i     (s2_group_q),
      .hit_i       (s2_hit_q),
      .line_i      (s2_line_q),
      .alloc_prev_i(alloc_prev_o),
      .alloc_i     (alloc_o),
      .hit_o       (s2_hit_o),
      .line_o      (s2_line_o)
  );

  assign s2_valid_o = s2_valid_q;
  assign s2_group_o = s2_group_q;

  ydm_ecc_cache_window u_free_window (
      .clk_i       (clk_i),
      .rst_ni      (rst_armed_n),
      .group_i     (w_group_i),
      .hit_i       (w_hit_i),
      .line_i      (w_line_i),
      .alloc_prev_i(w_alloc_prev_i),
      .alloc_i     (w_alloc_i),
      .hit_o       (w_hit_o),
      .line_o      (w_line_o)
  );

endmodule
