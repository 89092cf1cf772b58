`include "ydm_assert.svh"

module ydm_txq_rowhit
  import ydm_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input dram_addr_t [DEPTH-1:0] addr_i,
    input logic [DEPTH-1:0] hit_i,
    // only the bank, row and command fields matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input slot_cmd_t [1:0] slot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DEPTH-1:0] hit_o
);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic apply_cmd(logic hit, dram_addr_t addr, phy_cmd_t cmd);
    logic same_bank;
    logic result;
    same_bank = {cmd.bg, cmd.ba} == bank_of(addr);
    result = hit;
    if (cmd.valid) begin
      unique case (cmd.cmd)
        CMD_ACT: if (same_bank) result = cmd.row == addr.row;
        CMD_PRE, CMD_REFPB: if (same_bank) result = 1'b0;
        CMD_PREA, CMD_REFAB: result = 1'b0;
        default: result = hit;
      endcase
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slot 0 reaches the device before slot 1
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    logic after_first;

    assign after_first  = apply_cmd(hit_i[entry], addr_i[entry], slot_i[0].cmd);
    assign hit_o[entry] = apply_cmd(after_first, addr_i[entry], slot_i[1].cmd);
  end

endmodule
