module ydm_port_cover
  import ydm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input axi_ax_t aw_i,
    input logic aw_fire_i,
    input axi_ax_t ar_i,
    input logic ar_fire_i,
    input logic w_fire_i,
    input logic w_last_i
);

  // every burst type and size on either address channel
  for (genvar burst = 0; burst < 3; burst++) begin : g_burst
    for (genvar size = 0; size < 6; size++) begin : g_size
      burst_size_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
          ((aw_fire_i && (aw_i.burst == axi_burst_e'(burst)) && (aw_i.size == size))
          || (ar_fire_i && (ar_i.burst == axi_burst_e'(burst)) && (ar_i.size == size))));
    end
  end

  for (genvar length = 1; length < 16; length = length * 2 + 1) begin : g_wrap
    wrap_length_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
        ((aw_fire_i && (aw_i.burst == BURST_WRAP) && (aw_i.len == length))
        || (ar_fire_i && (ar_i.burst == BURST_WRAP) && (ar_i.len == length))));
  end

  // reset asserted between the first and the last beat of a write burst
  logic w_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_open_q <= 1'b0;
    end else if (w_fire_i) begin
      w_open_q <= !w_last_i;
    end
  end

  reset_half_burst_c: cover property (@(posedge clk_i)
      !rst_ni && $past(rst_ni) && $past(w_open_q));

endmodule

bind ydm_port ydm_port_cover u_cover (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .aw_i     (aw_i),
    .aw_fire_i(awvalid_i && awready_o),
    .ar_i     (ar_i),
    .ar_fire_i(arvalid_i && arready_o),
    .w_fire_i (wvalid_i && wready_o),
    .w_last_i (w_i.last)
);
