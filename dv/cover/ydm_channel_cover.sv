module ydm_channel_cover
  import ydm_pkg::*;
#(
    parameter int unsigned WRQ_DEPTH = 48,
    localparam int unsigned WRQ_W = $clog2(WRQ_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic seq_start_i,
    input seq_entry_e seq_entry_i,
    input logic seq_busy_i,
    input logic [WRQ_W:0] wr_count_i,
    input logic at_limit_i,
    input logic phy_upd_req_i,
    input logic zero_busy_i,
    input logic maint_gnt_i
);

  // a switch runs from its start until the sequencer's busy flag falls
  logic switch_q;
  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_q <= 1'b0;
      busy_q <= 1'b0;
    end else begin
      busy_q <= seq_busy_i;
      if (seq_start_i) begin
        switch_q <= seq_entry_i == SEQ_SWITCH;
      end else if (busy_q && !seq_busy_i) begin
        switch_q <= 1'b0;
      end
    end
  end

  switch_full_debt_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      seq_start_i && (seq_entry_i == SEQ_SWITCH) && (wr_count_i == (WRQ_W + 1)'(WRQ_DEPTH))
      && at_limit_i);

  update_mid_switch_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      switch_q && phy_upd_req_i);

  zero_fill_refresh_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      zero_busy_i && (wr_count_i != '0) && maint_gnt_i);

endmodule

bind ydm_channel ydm_channel_cover #(
    .WRQ_DEPTH(WRQ_DEPTH)
) u_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .seq_start_i       (seq_start_i),
    .seq_entry_i       (seq_entry_i),
    .seq_busy_i        (seq_busy_o),
    .wr_count_i        (wr_count),
    .at_limit_i        (u_refresh.limit),
    .phy_upd_req_i     (phy_upd_req_i),
    .zero_busy_i       (zero_busy),
    .maint_gnt_i       (maint_gnt)
);
