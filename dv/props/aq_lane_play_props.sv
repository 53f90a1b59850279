// Lane side of the drive collision rule, bound into every lane

`include "aq_assert.svh"

// A lane acts at most one instruction per cycle, and each PLAY, shelved MEASURE or FEEDFORWARD
// becomes its request exactly LANE_ISSUE_DEPTH later, with no other source of lane triggers. A
// shelved MEASURE whose request is not taken in that cycle gives its request up. Every lane trigger then
// reaches the port PLAY_LATENCY after its act, so two of them never meet in one port cycle. Only a
// meeting with an engine trigger is possible, and the drive channel resolves that one.
module aq_lane_play_props
  import aq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic act_play,
    input logic act_shelve,
    input logic act_feedforward,
    input logic clear,
    input logic meas_ready_i,
    input logic play_valid_o,
    input logic ff_valid_o
);

`ifdef AQ_ASSERTIONS_ON

  `AQ_STATIC_ASSERT(g_issue_depth, LANE_ISSUE_DEPTH == 1)

  logic act_play_q;
  logic act_shelve_q;
  logic act_feedforward_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      act_play_q <= 1'b0;
      act_shelve_q <= 1'b0;
      act_feedforward_q <= 1'b0;
    end else begin
      act_play_q <= act_play && !clear;
      act_shelve_q <= act_shelve && !clear;
      act_feedforward_q <= act_feedforward && !clear;
    end
  end

  `AQ_ASSERT(a_play_after_act, act_play && !clear |=> play_valid_o, clk_i, rst_ni)
  `AQ_ASSERT(a_shelve_after_act, act_shelve && !clear |=> play_valid_o == meas_ready_i, clk_i,
             rst_ni)
  `AQ_ASSERT(a_play_from_act, play_valid_o |-> act_play_q || act_shelve_q, clk_i, rst_ni)
  `AQ_ASSERT(a_lookup_after_act, act_feedforward && !clear |=> ff_valid_o, clk_i, rst_ni)
  `AQ_ASSERT(a_lookup_from_act, ff_valid_o |-> act_feedforward_q, clk_i, rst_ni)
  `AQ_ASSERT(a_one_trigger_per_act, $onehot0({act_play, act_shelve, act_feedforward}), clk_i,
             rst_ni)
  `AQ_COVER(c_play_back_to_back, play_valid_o && act_play, clk_i, rst_ni)
  `AQ_COVER(c_shelve_after_play, play_valid_o && act_shelve, clk_i, rst_ni)
  `AQ_COVER(c_lookup_after_play, play_valid_o && act_feedforward, clk_i, rst_ni)
  `AQ_COVER(c_play_after_lookup, ff_valid_o && act_play, clk_i, rst_ni)

`endif

endmodule
