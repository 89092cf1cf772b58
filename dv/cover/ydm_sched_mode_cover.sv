module ydm_sched_mode_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic write_mode_q_i,
    input logic write_mode_d_i,
    input logic lock_d_i,
    input logic lock_write_d_i,
    input logic rd_urgent_i,
    input logic wr_urgent_i,
    input logic rd_urgent_first_i
);

  mode_end_urgent_read_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_mode_q_i && !write_mode_d_i && lock_d_i && !lock_write_d_i);
  mode_kept_urgent_write_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_mode_q_i && write_mode_d_i && rd_urgent_i && wr_urgent_i && !rd_urgent_first_i);

endmodule

bind ydm_sched_mode ydm_sched_mode_cover u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .write_mode_q_i   (write_mode_q),
    .write_mode_d_i   (write_mode_d),
    .lock_d_i         (lock_d),
    .lock_write_d_i   (lock_write_d),
    .rd_urgent_i      (rd_urgent_q),
    .wr_urgent_i      (wr_urgent_q),
    .rd_urgent_first_i(rd_urgent_first)
);
