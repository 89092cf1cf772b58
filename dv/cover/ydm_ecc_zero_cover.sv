module ydm_ecc_zero_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    input logic req_gnt_i,
    input logic busy_i
);

  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy_i;
    end
  end

  // zero fill pieces and end
  zero_piece_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      req_valid_i && req_gnt_i);
  zero_done_c: cover property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && !busy_i);

endmodule

bind ydm_ecc_zero ydm_ecc_zero_cover u_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_o),
    .req_gnt_i  (req_gnt_i),
    .busy_i     (busy_o)
);
