`include "ydm_assert.svh"

module ydm_opctl
  import ydm_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 4,
    parameter int unsigned NUM_PORTS = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_req_i,
    input logic switch_req_i,
    input logic [POINT_W-1:0] switch_point_i,
    input logic drain_req_i,
    input logic [NUM_CHANNELS-1:0] seq_busy_i,
    input logic [NUM_CHANNELS-1:0] seq_join_i,
    input logic [NUM_CHANNELS-1:0] chan_empty_i,
    input logic [NUM_PORTS-1:0] port_idle_i,
    output logic [NUM_CHANNELS-1:0] seq_start_o,
    output seq_entry_e seq_entry_o,
    output logic [POINT_W-1:0] seq_point_o,
    output logic join_release_o,
    output logic cfg_state_o,
    output logic intake_stop_o,
    output logic switch_busy_o,
    output logic switch_ignored_o,
    output logic [POINT_W-1:0] cur_point_o
);

  typedef enum logic [2:0] {
    ST_CONFIG,
    ST_INIT,
    ST_RUN,
    ST_SWITCH,
    ST_DRAIN
  } state_e;

  state_e state_q;
  logic start_q;
  seq_entry_e entry_q;
  logic [POINT_W-1:0] point_q;
  logic [POINT_W-1:0] cur_point_q;
  logic [NUM_CHANNELS-1:0] seen_busy_q;
  logic [NUM_CHANNELS-1:0] finished_q;
  logic [NUM_CHANNELS-1:0] finished_d;
  logic all_finished;
  logic quiet;

  // a channel has finished once its busy flag has risen and fallen again
  assign finished_d = finished_q | (seen_busy_q & ~seq_busy_i);
  assign all_finished = (finished_d == '1);
  assign quiet = (port_idle_i == '1) && (chan_empty_i == '1) && (seq_busy_i == '0);

  logic accept_init;
  logic accept_switch;
  logic accept_drain;

  assign accept_init   = init_req_i && (state_q == ST_CONFIG);
  assign accept_switch = switch_req_i && (state_q == ST_RUN) && !init_req_i;
  assign accept_drain  = drain_req_i && (state_q == ST_RUN) && !accept_switch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_CONFIG;
      start_q <= 1'b0;
      entry_q <= SEQ_INIT;
      point_q <= '0;
      cur_point_q <= '0;
      seen_busy_q <= '0;
      finished_q <= '0;
    end else begin
      start_q <= 1'b0;
      if (start_q) begin
        seen_busy_q <= '0;
        finished_q  <= '0;
      end else begin
        seen_busy_q <= seen_busy_q | seq_busy_i;
        finished_q  <= finished_d;
      end

      unique case (state_q)
        ST_CONFIG: begin
          if (accept_init) begin
            state_q <= ST_INIT;
            start_q <= 1'b1;
            entry_q <= SEQ_INIT;
            point_q <= '0;
          end
        end
        ST_INIT: begin
          if (!start_q && all_finished) begin
            state_q <= ST_RUN;
            cur_point_q <= point_q;
          end
        end
        ST_RUN: begin
          if (accept_switch) begin
            state_q <= ST_SWITCH;
            start_q <= 1'b1;
            entry_q <= SEQ_SWITCH;
            point_q <= switch_point_i;
          end else if (accept_drain) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_SWITCH: begin
          if (!start_q && all_finished) begin
            state_q <= ST_RUN;
            cur_point_q <= point_q;
          end
        end
        default: begin
          if (quiet) begin
            state_q <= ST_CONFIG;
          end
        end
      endcase

    end
  end

  assign seq_start_o = start_q ? '1 : '0;
  assign seq_entry_o = entry_q;
  assign seq_point_o = point_q;
  assign join_release_o = ((state_q == ST_INIT) || (state_q == ST_SWITCH)) && (seq_join_i == '1);
  assign cfg_state_o = (state_q == ST_CONFIG) || (state_q == ST_INIT);
  assign intake_stop_o = (state_q == ST_DRAIN);
  assign switch_busy_o = (state_q == ST_SWITCH);
  // one pulse per refused request, the register block keeps the sticky flag
  assign switch_ignored_o = switch_req_i && !accept_switch;
  assign cur_point_o = cur_point_q;

  // every channel starts together and joins together
  `YDM_ASSERT(start_in_sequence_state_a,
              (seq_start_o != '0) |-> ((state_q == ST_INIT) || (state_q == ST_SWITCH)))
  `YDM_ASSERT(join_all_waiting_a, join_release_o |-> (seq_join_i == '1))
  logic cfg_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_prev_q <= 1'b1;
    end else begin
      cfg_prev_q <= cfg_state_o;
    end
  end

  `YDM_ASSERT(config_left_when_finished_a, (cfg_prev_q && !cfg_state_o) |-> (finished_q == '1))
  `YDM_ASSERT(config_entered_quiet_a, ((state_q == ST_DRAIN) && quiet) |=> cfg_state_o)
  `YDM_ASSERT_KNOWN(cfg_state_known_a, cfg_state_o)

endmodule
