// Centroids of one qubit and their update pipeline
//
// A result taken in cycle t moves the centroid of its physical class (the class before the shelve
// map) by d / 2^k rounded half up, with d = x - c. The result is registered first, because it
// arrives straight from the feedback network's last stage. Three stages then form d, shift it, and
// add it with its rounding bit to the centroid, which shows the new value from
// t + TRACK_UPDATE_DEPTH. A reload loads the references and drops every update in flight.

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
    // verilator lint_off UNUSEDSIGNAL // the tag and the reported class do not matter here
    input  result_t                             result_i,
    // verilator lint_on UNUSEDSIGNAL
    output centroid_t   [    NUM_CENTROIDS-1:0] centroid_o
);

  localparam int unsigned DiffWidth = IQ_WIDTH + 1;
  localparam int unsigned BelowIndexWidth = $clog2(DiffWidth + 1);

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic [TRACK_SHIFT_WIDTH-1:0] gain_t;

  `AQ_STATIC_ASSERT(g_depth, TRACK_UPDATE_DEPTH == 4)

  centroid_t [NUM_CENTROIDS-1:0] centroid_q;

  // Input stage. The class is kept one-hot, so the centroid select of stage 1 hangs directly
  // off registers.

  logic                     take;
  logic                     in_take_q;
  logic [NUM_CENTROIDS-1:0] in_class_q;
  qstate_e                  in_state_q;
  gain_t                    in_gain_q;
  iq_t                      in_i_q;
  iq_t                      in_q_q;

  assign take = result_valid_i && running_i && result_i.length == length_i
      && result_i.physical != STATE_AMBIGUOUS && !result_i.adc_fault;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_take_q <= 1'b0;
    end else begin
      in_take_q <= take && !reload_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int j = 0; j < NUM_CENTROIDS; j++) begin
        in_class_q[j] <= result_i.physical == qstate_e'(j);
      end
      in_state_q <= result_i.physical;
      in_gain_q  <= gain_i;
      in_i_q     <= result_i.i;
      in_q_q     <= result_i.q;
    end
  end

  // Stage 1: d = x - c

  centroid_t subtracted;

  always_comb begin
    subtracted = '0;
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      subtracted |= in_class_q[j] ? centroid_q[j] : '0;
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
      diff_valid_q <= in_take_q && !reload_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take_q) begin
      diff_state_q <= in_state_q;
      diff_gain_q  <= in_gain_q;
      diff_i_q     <= diff_t'(in_i_q) - diff_t'(subtracted.i);
      diff_q_q     <= diff_t'(in_q_q) - diff_t'(subtracted.q);
    end
  end

  // Stage 2: d >>> k, and d[k-1] for k >= 1, which stage 3 adds as its carry. The centroid to move
  // is taken here, so the sum in stage 3 has no select in front of it.

  function automatic logic round_bit(diff_t diff, gain_t gain);
    logic [DiffWidth:0] below;
    below = {diff, 1'b0};
    return below[BelowIndexWidth'(gain)];
  endfunction

  centroid_t current;

  always_comb begin
    current = '0;
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      if (diff_state_q == qstate_e'(j)) begin
        current = centroid_q[j];
      end
    end
  end

  logic      [NUM_CENTROIDS-1:0] write_q;
  centroid_t                     base_q;
  iq_t                           delta_i_q;
  iq_t                           delta_q_q;
  logic                          round_i_q;
  logic                          round_q_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      for (int j = 0; j < NUM_CENTROIDS; j++) begin
        write_q[j] <= diff_valid_q && !reload_i && diff_state_q == qstate_e'(j);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (diff_valid_q) begin
      base_q    <= current;
      delta_i_q <= iq_t'(diff_i_q >>> diff_gain_q);
      delta_q_q <= iq_t'(diff_q_q >>> diff_gain_q);
      round_i_q <= round_bit(diff_i_q, diff_gain_q);
      round_q_q <= round_bit(diff_q_q, diff_gain_q);
    end
  end

  // Stage 3: c + delta. The new value lies between c and x, so the low 32 bits are exact. The
  // centroid is still the one that stage 1 subtracted, because the takes of a qubit are at least
  // TRACK_UPDATE_DEPTH cycles apart and each has landed before the next is subtracted.

  centroid_t moved_value;

  assign moved_value.i = base_q.i + delta_i_q + iq_t'(round_i_q);
  assign moved_value.q = base_q.q + delta_q_q + iq_t'(round_q_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      centroid_q <= '0;
    end else if (reload_i) begin
      centroid_q <= reference_i;
    end else begin
      for (int j = 0; j < NUM_CENTROIDS; j++) begin
        if (write_q[j]) begin
          centroid_q[j] <= moved_value;
        end
      end
    end
  end

  assign centroid_o = centroid_q;

  // Assertions
  `AQ_ASSERT_KNOWN(a_control_known, {reload_i, result_valid_i, in_take_q, diff_valid_q, write_q},
                   clk_i, rst_ni)
  `AQ_ASSERT(a_class_one_hot, in_take_q |-> $onehot(in_class_q), clk_i, rst_ni)
  `AQ_ASSERT(a_take_known, result_valid_i |-> !$isunknown({take, result_i.physical}), clk_i, rst_ni)
  `AQ_ASSERT(a_takes_apart, take |=> !take [* TRACK_UPDATE_DEPTH - 1], clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  // The moved centroid TRACK_UPDATE_DEPTH cycles after the take, from the wide formula and the
  // centroid as it is in the take cycle
  centroid_t          taken;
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

  always_comb begin
    taken = '0;
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      if (result_i.physical == qstate_e'(j)) begin
        taken = centroid_q[j];
      end
    end
  end

  assign expect_i = moved(taken.i, result_i.i, gain_i);
  assign expect_q = moved(taken.q, result_i.q, gain_i);

  for (genvar j = 0; j < NUM_CENTROIDS; j++) begin : g_assert_class
    `AQ_ASSERT(a_update_visible,
               (take && result_i.physical == qstate_e'(j) && !reload_i) ##1 !reload_i [* 3] |=>
                   64'(centroid_q[j].i) == $past(
                   expect_i, TRACK_UPDATE_DEPTH
               ) && 64'(centroid_q[j].q) == $past(
                   expect_q, TRACK_UPDATE_DEPTH
               ),
               clk_i, rst_ni)
    `AQ_COVER(c_move, take && result_i.physical == qstate_e'(j), clk_i, rst_ni)
  end
`endif

  `AQ_COVER(c_gain_zero, take && gain_i == '0, clk_i, rst_ni)
  `AQ_COVER(c_gain_max, take && gain_i == '1, clk_i, rst_ni)
  `AQ_COVER(c_reload_drops, (in_take_q || diff_valid_q || |write_q) && reload_i, clk_i, rst_ni)

endmodule
