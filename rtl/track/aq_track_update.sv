// Centroids of one qubit and their update pipeline
//
// A result taken in cycle t moves the centroid of its class by d / 2^k rounded half up, with
// d = x - c. The three stages form d, shift and round it, and add it to the centroid, which shows
// the new value from t + TRACK_UPDATE_DEPTH. A reload loads the references and drops every update
// in flight.

`include "aq_assert.svh"

module aq_track_update
  import aq_pkg::*;
(
    input  logic                                clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                reload_i,
    input  centroid_t   [    NUM_CENTROIDS-1:0] reference_i,
    input  logic                                running_i,
    input  window_len_t                         length_i,
    input  logic        [TRACK_SHIFT_WIDTH-1:0] gain_i,
    input  logic                                result_valid_i,
    // verilator lint_off UNUSEDSIGNAL // the tag of a result does not matter here
    input  result_t                             result_i,
    // verilator lint_on UNUSEDSIGNAL
    output centroid_t   [    NUM_CENTROIDS-1:0] centroid_o
);

  localparam int unsigned DiffWidth = IQ_WIDTH + 1;
  localparam int unsigned BelowIndexWidth = $clog2(DiffWidth + 1);

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [TRACK_SHIFT_WIDTH-1:0] gain_t;

  `AQ_STATIC_ASSERT(g_depth, TRACK_UPDATE_DEPTH == 3)

  centroid_t [NUM_CENTROIDS-1:0] centroid_q;

  // Stage 1: d = x - c

  logic                          take;
  centroid_t                     current;

  assign take = result_valid_i && running_i && result_i.length == length_i
      && result_i.state != STATE_AMBIGUOUS && !result_i.adc_fault;

  always_comb begin
    current = '0;
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      if (result_i.state == qstate_e'(j)) begin
        current = centroid_q[j];
      end
    end
  end

  logic    diff_valid_q;
  qstate_e diff_state_q;
  gain_t   diff_gain_q;
  diff_t   diff_i_q;
  diff_t   diff_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= take && !reload_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      diff_state_q <= result_i.state;
      diff_gain_q  <= gain_i;
      diff_i_q     <= diff_t'(result_i.i) - diff_t'(current.i);
      diff_q_q     <= diff_t'(result_i.q) - diff_t'(current.q);
    end
  end

  // Stage 2: delta = (d >>> k) + d[k-1], the second term only for k >= 1

  function automatic diff_t round_shift(diff_t diff, gain_t gain);
    logic [DiffWidth:0] below;
    below = {diff, 1'b0};
    return (diff >>> gain) + diff_t'(below[BelowIndexWidth'(gain)]);
  endfunction

  logic    delta_valid_q;
  qstate_e delta_state_q;
  iq_t     delta_i_q;
  iq_t     delta_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_valid_q <= 1'b0;
    end else begin
      delta_valid_q <= diff_valid_q && !reload_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (diff_valid_q) begin
      delta_state_q <= diff_state_q;
      delta_i_q     <= iq_t'(round_shift(diff_i_q, diff_gain_q));
      delta_q_q     <= iq_t'(round_shift(diff_q_q, diff_gain_q));
    end
  end

  // Stage 3: c + delta. The new value lies between c and x, so the low 32 bits are exact. The
  // centroid still holds the value that stage 1 read, because the takes of a qubit are at least
  // TRACK_UPDATE_DEPTH cycles apart.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centroid_q <= '0;
    end else if (reload_i) begin
      centroid_q <= reference_i;
    end else if (delta_valid_q) begin
      for (int j = 0; j < NUM_CENTROIDS; j++) begin
        if (delta_state_q == qstate_e'(j)) begin
          centroid_q[j].i <= centroid_q[j].i + delta_i_q;
          centroid_q[j].q <= centroid_q[j].q + delta_q_q;
        end
      end
    end
  end

  assign centroid_o = centroid_q;

  // Assertions
  `AQ_ASSERT_KNOWN(a_control_known, {reload_i, result_valid_i, diff_valid_q, delta_valid_q}, clk_i,
                   rst_ni)
  `AQ_ASSERT(a_take_known, result_valid_i |-> !$isunknown({take, result_i.state}), clk_i, rst_ni)
  `AQ_ASSERT(a_takes_apart, take |=> !take [* TRACK_UPDATE_DEPTH - 1], clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  // The moved centroid TRACK_UPDATE_DEPTH cycles after the take, from the wide formula
  logic signed [63:0] expect_i;
  logic signed [63:0] expect_q;

  function automatic logic signed [63:0] moved(iq_t centroid, iq_t x, gain_t gain);
    logic signed [63:0] diff;
    diff = 64'(x) - 64'(centroid);
    if (gain == 0) begin
      return 64'(centroid) + diff;
    end
    return 64'(centroid) + ((diff + (64'sd1 <<< (gain - 1))) >>> gain);
  endfunction

  assign expect_i = moved(current.i, result_i.i, gain_i);
  assign expect_q = moved(current.q, result_i.q, gain_i);

  for (genvar j = 0; j < NUM_CENTROIDS; j++) begin : g_assert_class
    `AQ_ASSERT(a_update_visible,
               (take && result_i.state == qstate_e'(j) && !reload_i) ##1 !reload_i [* 2] |=>
                   64'(centroid_q[j].i) == $past(
                   expect_i, TRACK_UPDATE_DEPTH
               ) && 64'(centroid_q[j].q) == $past(
                   expect_q, TRACK_UPDATE_DEPTH
               ),
               clk_i, rst_ni)
    `AQ_COVER(c_move, take && result_i.state == qstate_e'(j), clk_i, rst_ni)
  end
`endif

  `AQ_COVER(c_gain_zero, take && gain_i == '0, clk_i, rst_ni)
  `AQ_COVER(c_gain_max, take && gain_i == '1, clk_i, rst_ni)
  `AQ_COVER(c_reload_drops, (diff_valid_q || delta_valid_q) && reload_i, clk_i, rst_ni)

endmodule
