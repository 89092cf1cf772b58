module ydm_ecc_merge_cover
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic fill_valid_i,
    input logic done_i,
    input logic [ECC_WORDS-1:0] check_poison_i,
    input logic head_valid_i,
    input logic merge_valid_i,
    input logic write_valid_i,
    input logic slot_busy_i,
    input logic slot_rd_req_i,
    input logic slot_rd_gnt_i,
    input logic line_rd_req_i,
    input logic line_rd_gnt_i
);

  // fills merged and poisoned
  fill_returned_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i);
  merge_done_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_i);
  poisoned_word_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && (check_poison_i != '0));

  // merges in flight together
  three_merges_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_i && merge_valid_i && write_valid_i);
  same_slot_wait_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_i && slot_busy_i);

  // buffer ports refused
  slot_read_wait_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      slot_rd_req_i && !slot_rd_gnt_i);
  line_read_wait_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      line_rd_req_i && !line_rd_gnt_i);

endmodule

bind ydm_ecc_merge ydm_ecc_merge_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fill_valid_i  (fill_valid_i),
    .done_i        (done_o),
    .check_poison_i(check_poison_o),
    .head_valid_i  (head_valid),
    .merge_valid_i (merge_valid_q),
    .write_valid_i (write_valid_q),
    .slot_busy_i   (slot_busy),
    .slot_rd_req_i (slot_rd_req_o),
    .slot_rd_gnt_i (slot_rd_gnt_i),
    .line_rd_req_i (line_rd_req_o),
    .line_rd_gnt_i (line_rd_gnt_i)
);
