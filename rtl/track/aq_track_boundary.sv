// Shared boundary unit: three tracked boundaries and the drift check of one qubit per read
//
// The tracker reads one qubit at a time, TRACK_SLOT cycles apart at the closest. We register the
// read, run the three bisectors and the drift check from those registers and report the set as
// complete exactly TRACK_SET_LATENCY cycles after the read.

`include "aq_assert.svh"

module aq_track_boundary
  import aq_pkg::*;
(
    input  logic                              clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    // qubit read in cycle r
    input  logic                              read_i,
    input  qubit_id_t                         read_qubit_i,
    input  track_gen_t                        read_generation_i,
    input  centroid_t     [NUM_CENTROIDS-1:0] read_centroid_i,
    // verilator lint_off UNUSEDSIGNAL // the unit reads the tracking fields and the threshold shift
    input  qubit_cfg_t                        read_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // its set in r + TRACK_SET_LATENCY
    output logic                              done_o,
    output qubit_id_t                         done_qubit_o,
    output track_gen_t                        done_generation_o,
    output boundary_set_t                     done_set_o,
    output track_alarm_t                      done_alarm_o
);

  localparam int unsigned BisectorDepth = 10;
  localparam int unsigned DriftDepth = 2;
  localparam int unsigned AgeWidth = $clog2(TRACK_SET_LATENCY + 1);
  localparam int unsigned DeviationWidth = IQ_WIDTH + 1;
  localparam int unsigned ReachWidth = IQ_WIDTH + 2;

  typedef logic signed [DeviationWidth-1:0] deviation_t;
  typedef logic signed [ReachWidth-1:0] reach_t;
  typedef logic [AgeWidth-1:0] age_t;

  `AQ_STATIC_ASSERT(g_latency,
                    BisectorDepth + 1 <= TRACK_SET_LATENCY && DriftDepth + 1 <= TRACK_SET_LATENCY)
  `AQ_STATIC_ASSERT(g_slot, TRACK_SET_LATENCY < TRACK_SLOT)
  `AQ_STATIC_ASSERT(g_boundaries, NUM_BOUNDARIES == 3 && NUM_CENTROIDS == 3)

  // Read registers. They hold until the next read, TRACK_SLOT cycles later at the soonest, so
  // every stage behind them settles and keeps its value until the set completes.
  qubit_id_t                              qubit_q;
  track_gen_t                             generation_q;
  centroid_t  [        NUM_CENTROIDS-1:0] centroid_q;
  centroid_t  [        NUM_CENTROIDS-1:0] reference_q;
  logic       [             IQ_WIDTH-1:0] limit_in_phase_q;
  logic       [             IQ_WIDTH-1:0] limit_quadrature_q;
  coef_t      [       NUM_BOUNDARIES-1:0] margin_q;
  logic       [THRESHOLD_SHIFT_WIDTH-1:0] shift_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      qubit_q            <= read_qubit_i;
      generation_q       <= read_generation_i;
      centroid_q         <= read_centroid_i;
      reference_q        <= read_cfg_i.track_ref;
      limit_in_phase_q   <= read_cfg_i.track_limit_i;
      limit_quadrature_q <= read_cfg_i.track_limit_q;
      margin_q           <= read_cfg_i.track_margin;
      shift_q            <= read_cfg_i.disc_shift;
    end
  end

  // Completion timer
  logic busy_q;
  age_t age_q;

  assign done_o = busy_q && age_q == age_t'(TRACK_SET_LATENCY);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      age_q  <= '0;
    end else if (read_i) begin
      busy_q <= 1'b1;
      age_q  <= age_t'(1);
    end else if (done_o) begin
      busy_q <= 1'b0;
      age_q  <= '0;
    end else if (busy_q) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Bisectors of the pairs (0, 1), (1, 2) and (0, 2)
  coef_t [NUM_BOUNDARIES-1:0] a;
  coef_t [NUM_BOUNDARIES-1:0] b;
  coef_t [NUM_BOUNDARIES-1:0] c;
  logic  [NUM_BOUNDARIES-1:0] saturate;

  for (genvar k = 0; k < NUM_BOUNDARIES; k++) begin : g_bisector
    localparam int unsigned U = (k == 1) ? 1 : 0;
    localparam int unsigned V = (k == 0) ? 1 : 2;

    aq_track_bisector #(
        .BISECTOR_DEPTH(BisectorDepth)
    ) u_bisector (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .u_i       (centroid_q[U]),
        .v_i       (centroid_q[V]),
        .margin_i  (margin_q[k]),
        .shift_i   (shift_q),
        .a_o       (a[k]),
        .b_o       (b[k]),
        .c_o       (c[k]),
        .saturate_o(saturate[k])
    );
  end

  // Drift: |centroid - reference| > limit is D > L or D < -L, one 34-bit add each
  deviation_t [NUM_CENTROIDS-1:0] deviation_i_q;
  deviation_t [NUM_CENTROIDS-1:0] deviation_q_q;

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      deviation_i_q[j] <= deviation_t'(centroid_q[j].i) - deviation_t'(reference_q[j].i);
      deviation_q_q[j] <= deviation_t'(centroid_q[j].q) - deviation_t'(reference_q[j].q);
    end
  end

  function automatic logic beyond(deviation_t deviation, logic [IQ_WIDTH-1:0] limit);
    reach_t above;
    reach_t below;
    above = reach_t'(deviation) + ~reach_t'({1'b0, limit});
    below = reach_t'(deviation) + reach_t'({1'b0, limit});
    return !above[ReachWidth-1] || below[ReachWidth-1];
  endfunction

  logic [NUM_CENTROIDS-1:0] beyond_i;
  logic [NUM_CENTROIDS-1:0] beyond_q;

  for (genvar j = 0; j < NUM_CENTROIDS; j++) begin : g_drift
    assign beyond_i[j] = beyond(deviation_i_q[j], limit_in_phase_q);
    assign beyond_q[j] = beyond(deviation_q_q[j], limit_quadrature_q);
  end

  logic drift_i_q;
  logic drift_q_q;

  always_ff @(posedge clk_i) begin
    drift_i_q <= |beyond_i;
    drift_q_q <= |beyond_q;
  end

  assign done_qubit_o = qubit_q;
  assign done_generation_o = generation_q;
  assign done_set_o.a = a;
  assign done_set_o.b = b;
  assign done_set_o.c = c;
  assign done_alarm_o.saturate = |saturate;
  assign done_alarm_o.drift_q = drift_q_q;
  assign done_alarm_o.drift_i = drift_i_q;

  // Assertions
  `AQ_ASSERT_KNOWN(a_control_known, {read_i, busy_q, done_o}, clk_i, rst_ni)
  `AQ_ASSERT(a_read_known, read_i |-> !$isunknown
                           ({read_qubit_i, read_generation_i, read_centroid_i}), clk_i, rst_ni)
  `AQ_ASSERT(a_read_apart, read_i |-> !busy_q, clk_i, rst_ni)
  `AQ_ASSERT(a_done_after_read, read_i |-> ##TRACK_SET_LATENCY done_o, clk_i, rst_ni)
  // verilator lint_off TICKCOUNT // one bit, 40 cycles deep
  `AQ_ASSERT(a_done_from_read, done_o |-> $past(read_i, TRACK_SET_LATENCY), clk_i, rst_ni)
  // verilator lint_on TICKCOUNT
  `AQ_ASSERT(a_done_known, done_o |-> !$isunknown({done_qubit_o, done_generation_o, done_set_o,
                                                   done_alarm_o}), clk_i, rst_ni)
  `AQ_COVER(c_drift_i, done_o && done_alarm_o.drift_i, clk_i, rst_ni)
  `AQ_COVER(c_drift_q, done_o && done_alarm_o.drift_q, clk_i, rst_ni)
  `AQ_COVER(c_saturate, done_o && done_alarm_o.saturate, clk_i, rst_ni)

endmodule
