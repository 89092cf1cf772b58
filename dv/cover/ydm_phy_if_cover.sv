module ydm_phy_if_cover
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ratio_e ratio_i,
    input logic phy_rddata_valid_i
);

  // read data at each ratio
  ratio_16_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      phy_rddata_valid_i && (ratio_i == RATIO_16));
  ratio_8_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      phy_rddata_valid_i && (ratio_i == RATIO_8));
  ratio_4_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      phy_rddata_valid_i && (ratio_i == RATIO_4));

endmodule

bind ydm_phy_if ydm_phy_if_cover u_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .ratio_i           (tset_i.ratio),
    .phy_rddata_valid_i(phy_rddata_valid_i)
);
