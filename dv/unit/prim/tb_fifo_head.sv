module tb_fifo_head #(
    parameter int unsigned DEPTH = 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       push_i,
    input  logic [                7:0] data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output logic [                7:0] data_o,
    output logic                       empty_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  // The fifo sees its reset only once the test has driven it low, so that no check runs on
  // the random state before the first reset.
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen <= 1'b1;
    end
  end

  assign rst_n = rst_ni && reset_seen;

  ydm_fifo_head #(
      .data_t(logic [7:0]),
      .DEPTH (DEPTH)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .flush_i(flush_i),
      .push_i (push_i),
      .data_i (data_i),
      .full_o (full_o),
      .pop_i  (pop_i),
      .data_o (data_o),
      .empty_o(empty_o),
      .count_o(count_o)
  );

endmodule
