module ydm_txq_wr_cover #(
    parameter int unsigned DEPTH = 48
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [DEPTH-1:0] pick_check_i,
    input logic [DEPTH-1:0] gather_i,
    input logic [DEPTH-1:0] members_i,
    input logic [DEPTH-1:0] pending_i,
    input logic [DEPTH-1:0] pinned_i,
    input logic [DEPTH-1:0] keep_i,
    input logic [DEPTH-1:0] left_i,
    input logic [DEPTH-1:0][DEPTH-1:0] group_i,
    input logic [DEPTH-1:0] data_ready_i,
    input logic [DEPTH-1:0] urgent_i,
    input logic [DEPTH-1:0] fill_pending_i
);

  // A check WR issued while a write of its group can still issue its data WR has skipped the
  // wait, which only an urgent write of the group allows.
  logic [DEPTH-1:0] skipped_wait;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      skipped_wait[entry] = pick_check_i[entry] && ((group_i[entry] & data_ready_i) != '0)
          && (urgent_i[entry] || ((group_i[entry] & pending_i & urgent_i) != '0));
    end
  end

  // gathers
  check_wr_carries_two_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (pick_check_i != '0) && !$onehot(gather_i));
  gather_left_out_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (pick_check_i != '0) && ((members_i & pending_i & (pinned_i | keep_i) & ~pick_check_i) != '0));
  left_out_carried_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      (pick_check_i != '0) && ((gather_i & left_i) != '0));

  // urgent check wr
  urgent_check_wr_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      skipped_wait != '0);

  // write waiting for its fill
  fill_pending_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      fill_pending_i != '0);

endmodule

bind ydm_txq_wr ydm_txq_wr_cover #(
    .DEPTH(DEPTH)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .pick_check_i  (pick_check),
    .gather_i      (gather),
    .members_i     (gather_members),
    .pending_i     (wr_valid_q & wr_sent_q),
    .pinned_i      (pinned_o),
    .keep_i        (keep_i),
    .left_i        (wr_left_q),
    .group_i       (wr_group_q),
    .data_ready_i  (data_ready),
    .urgent_i      (urgent_i),
    .fill_pending_i(wr_valid_q & wr_fill_q)
);
