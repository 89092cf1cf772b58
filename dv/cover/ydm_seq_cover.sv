module ydm_seq_cover
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic issued_i,
    input cmd_e cmd_i
);

  power_down_entry_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      issued_i && (cmd_i == CMD_PDE));
  power_down_exit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      issued_i && (cmd_i == CMD_PDX));
  self_refresh_entry_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      issued_i && (cmd_i == CMD_SRE));
  self_refresh_exit_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      issued_i && (cmd_i == CMD_SRX));

endmodule

bind ydm_seq ydm_seq_cover u_cover (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .issued_i(cmd_req_o && cmd_gnt_i),
    .cmd_i   (cmd_o.cmd)
);
