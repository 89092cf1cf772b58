module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  // Enables and mask bits are taken as active high, because the library gives
  // no polarity. A read of the word being written returns X.
  logic [45:0] memory_q[32];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && raddr_in == waddr_in) begin
        rdata_out <= 'x;
      end else begin
        rdata_out <= memory_q[raddr_in];
      end
    end
  end

endmodule
