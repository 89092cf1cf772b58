module ydm_sched_mode_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic write_mode_q_i,
    input logic write_mode_d_i,
    input logic switch_urgent_i,
    input logic oldest_here_i,
    input logic oldest_there_i,
    input logic served_i,
    input logic rd_urgent_i
);

  mode_end_urgent_read_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_mode_q_i && !write_mode_d_i && switch_urgent_i);
  mode_kept_urgent_write_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_mode_q_i && write_mode_d_i && oldest_here_i && rd_urgent_i);
  mode_served_batch_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      oldest_there_i && served_i);

endmodule

bind ydm_sched_mode ydm_sched_mode_cover u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .write_mode_q_i (write_mode_q),
    .write_mode_d_i (write_mode_d),
    .switch_urgent_i(switch_urgent),
    .oldest_here_i  (oldest_here),
    .oldest_there_i (oldest_there),
    .served_i       (served),
    .rd_urgent_i    (rd_urgent_q)
);
