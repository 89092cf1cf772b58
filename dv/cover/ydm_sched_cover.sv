module ydm_sched_cover
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic maint_req_i,
    input logic maint_gnt_i,
    input logic maint_urgent_i,
    input phy_cmd_t maint_cmd_i,
    input logic [NUM_BANKS-1:0] hit_pending_i
);

  hits_meet_refresh_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      maint_req_i && maint_gnt_i && maint_urgent_i
      && (maint_cmd_i.cmd inside {CMD_PRE, CMD_REFPB})
      && hit_pending_i[{maint_cmd_i.bg, maint_cmd_i.ba}]);

endmodule

bind ydm_sched ydm_sched_cover u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .maint_req_i   (maint_req_i),
    .maint_gnt_i   (maint_gnt_o),
    .maint_urgent_i(maint_urgent_i),
    .maint_cmd_i   (maint_cmd_i),
    .hit_pending_i (hit_pending_o)
);
