module ydm_ecc_merge_cover
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic fill_valid_i,
    input logic done_i,
    input logic [ECC_WORDS-1:0] check_poison_i
);

  // fills merged and poisoned
  fill_returned_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_i);
  merge_done_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_i);
  poisoned_word_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_i && (check_poison_i != '0));

endmodule

bind ydm_ecc_merge ydm_ecc_merge_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .fill_valid_i  (fill_valid_i),
    .done_i        (done_o),
    .check_poison_i(check_poison_o)
);
