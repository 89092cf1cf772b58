module ydm_ecc_wcheck_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic inject_i,
    input logic two_bits_i
);

  // injection on a check wr
  inject_single_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      inject_i && !two_bits_i);
  inject_double_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      inject_i && two_bits_i);

endmodule

bind ydm_ecc_wcheck ydm_ecc_wcheck_cover u_cover (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .inject_i  (inject_done_o),
    .two_bits_i(inject_i.two_bits)
);
