`include "ydm_assert.svh"

module ydm_skid #(
    parameter type data_t = logic [7:0]
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    input  logic  valid_i,
    output logic  ready_o,
    input  data_t data_i,
    output logic  valid_o,
    input  logic  ready_i,
    output data_t data_o
);

  logic output_valid_d, output_valid_q;
  logic skid_valid_d, skid_valid_q;
  data_t output_data_q;
  data_t skid_data_q;
  logic  accept;
  logic  output_free;
  logic  load_output;
  logic  load_skid;

  // ready_o depends only on the skid flop, never on ready_i
  assign ready_o = !skid_valid_q;
  assign valid_o = output_valid_q;
  assign data_o = output_data_q;

  assign accept = valid_i && ready_o;
  assign output_free = !output_valid_q || ready_i;
  assign load_output = output_free && (skid_valid_q || accept);
  assign load_skid = accept && !output_free;

  // occupancy
  always_comb begin
    output_valid_d = output_valid_q;
    skid_valid_d   = skid_valid_q;

    if (output_free) begin
      output_valid_d = skid_valid_q || accept;
      skid_valid_d   = 1'b0;
    end
    if (load_skid) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      output_valid_q <= 1'b0;
      skid_valid_q   <= 1'b0;
    end else begin
      output_valid_q <= output_valid_d;
      skid_valid_q   <= skid_valid_d;
    end
  end

  // data
  always_ff @(posedge clk_i) begin
    if (load_output) begin
      output_data_q <= skid_valid_q ? skid_data_q : data_i;
    end
    if (load_skid) begin
      skid_data_q <= data_i;
    end
  end

  // checks
  `YDM_ASSERT(skid_only_when_output_full_a, skid_valid_q |-> output_valid_q)
  `YDM_ASSERT(output_held_a, valid_o && !ready_i |=> valid_o && $stable(data_o))
  `YDM_ASSERT_KNOWN(valid_known_a, valid_o)
  `YDM_ASSERT_KNOWN(ready_known_a, ready_o)
  `YDM_COVER(skid_used_c, load_skid)

endmodule
