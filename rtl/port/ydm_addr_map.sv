`include "ydm_assert.svh"

module ydm_addr_map
  import ydm_pkg::*;
#(
  parameter int unsigned NUM_CHANNELS = 4
) (
  input map_cfg_t map_cfg_i,
  input logic [AXI_ADDR_W-1:0] addr_i,
  output logic [CHAN_W-1:0] chan_o,
  output dram_addr_t addr_o,
  output logic out_of_range_o
);

  // placeholder until the unit body lands
  assign chan_o = '0;
  assign addr_o = '0;
  assign out_of_range_o = '0;

endmodule
