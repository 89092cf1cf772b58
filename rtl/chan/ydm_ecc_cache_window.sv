`include "ydm_assert.svh"

module ydm_ecc_cache_window
  import ydm_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  ecc_group_t                  group_i,
    input  logic                        hit_i,
    input  logic       [ECC_LINE_W-1:0] line_i,
    input  ecc_alloc_t                  alloc_prev_i,
    input  ecc_alloc_t                  alloc_i,
    output logic                        hit_o,
    output logic       [ECC_LINE_W-1:0] line_o
);

  typedef struct packed {
    logic                  hit;
    logic [ECC_LINE_W-1:0] line;
  } lookup_t;

  // One check rd retags one line, so applying the allocations in issue order
  // follows the tag of the piece's group exactly.
  function automatic lookup_t apply(lookup_t lookup, ecc_group_t group, ecc_alloc_t alloc);
    lookup_t result;
    result = lookup;
    if (alloc.valid && (alloc.group == group)) begin
      result.hit  = 1'b1;
      result.line = alloc.line;
    end else if (alloc.valid && lookup.hit && (alloc.line == lookup.line)) begin
      result.hit = 1'b0;
    end
    return result;
  endfunction

  lookup_t stage1;
  lookup_t after_prev;
  lookup_t resolved;

  assign stage1.hit = hit_i;
  assign stage1.line = line_i;
  assign after_prev = apply(stage1, group_i, alloc_prev_i);
  assign resolved = apply(after_prev, group_i, alloc_i);

  assign hit_o = resolved.hit;
  assign line_o = resolved.line;

  // checks
  `YDM_ASSERT(fetched_taken_a,
              alloc_i.valid && (alloc_i.group == group_i) |-> hit_o && (line_o == alloc_i.line))
  `YDM_ASSERT(retagged_dropped_a,
              alloc_i.valid && (alloc_i.group != group_i) |-> !hit_o || (line_o != alloc_i.line))

endmodule
