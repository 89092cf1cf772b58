module ydm_opctl_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic switch_req_i,
    input logic accept_switch_i,
    input logic in_init_i,
    input logic in_switch_i
);

  logic ignored;

  assign ignored = switch_req_i && !accept_switch_i;

  switch_ignored_in_init_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ignored && in_init_i);
  switch_ignored_in_switch_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      ignored && in_switch_i);

endmodule

bind ydm_opctl ydm_opctl_cover u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .switch_req_i   (switch_req_i),
    .accept_switch_i(accept_switch),
    .in_init_i      (state_q == ST_INIT),
    .in_switch_i    (state_q == ST_SWITCH)
);
