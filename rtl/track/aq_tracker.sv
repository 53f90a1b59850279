// Centroid tracking of all qubits
//
// Every qubit keeps three centroids that its classified results move, and one boundary unit
// shared by all qubits turns them into a set of boundaries in the qubit's slot of NOW mod
// TRACK_PERIOD. A kept set or alarm waits until the qubit's next shot start and reaches the
// discriminator only then. The host reads a qubit's centroids, coefficients and status together
// through the snapshot register.

`include "aq_assert.svh"

module aq_tracker
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                           clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  time_t                          now_i,
    input  qubit_cfg_t    [NUM_QUBITS-1:0] cfg_i,
    // reload cycle, in which cfg_i already shows the new set
    input  logic          [NUM_QUBITS-1:0] reload_i,
    input  logic          [NUM_QUBITS-1:0] shot_start_i,
    // results at the end of the feedback network
    input  logic          [NUM_QUBITS-1:0] result_valid_i,
    input  result_t       [NUM_QUBITS-1:0] result_i,
    output boundary_set_t [NUM_QUBITS-1:0] coef_o,
    output track_epoch_t  [NUM_QUBITS-1:0] epoch_o,
    output logic          [NUM_QUBITS-1:0] alarm_o,
    output logic          [NUM_QUBITS-1:0] alarm_event_o,
    output track_status_t [NUM_QUBITS-1:0] status_o,
    input  logic                           snap_valid_i,
    input  qubit_id_t                      snap_qubit_i,
    output track_snap_t                    snap_o
);

  localparam int unsigned SlotLow = $clog2(TRACK_SLOT);
  localparam int unsigned SlotHigh = $clog2(TRACK_PERIOD) - 1;

  `AQ_STATIC_ASSERT(g_qubits, NUM_QUBITS >= 1 && NUM_QUBITS <= MAX_QUBITS)
  `AQ_STATIC_ASSERT(
      g_slots,
      2 ** SlotLow == TRACK_SLOT && 2 ** (SlotHigh + 1) == TRACK_PERIOD && SlotHigh + 1 - SlotLow == QUBIT_ID_WIDTH)

  // Per-qubit centroids and boundary state
  centroid_t     [NUM_QUBITS-1:0][NUM_CENTROIDS-1:0] centroid;
  logic          [NUM_QUBITS-1:0]                    running;
  track_gen_t    [NUM_QUBITS-1:0]                    generation;
  track_alarm_t  [NUM_QUBITS-1:0]                    kind;

  logic                                              done;
  qubit_id_t                                         done_qubit;
  track_gen_t                                        done_generation;
  boundary_set_t                                     done_set;
  track_alarm_t                                      done_alarm;

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_qubit
    boundary_set_t host_set;

    assign host_set.a = cfg_i[q].disc_a;
    assign host_set.b = cfg_i[q].disc_b;
    assign host_set.c = cfg_i[q].disc_c;

    aq_track_update u_update (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .reload_i      (reload_i[q]),
        .reference_i   (cfg_i[q].track_ref),
        .running_i     (running[q]),
        .length_i      (cfg_i[q].track_length),
        .gain_i        (cfg_i[q].track_shift),
        .result_valid_i(result_valid_i[q]),
        .result_i      (result_i[q]),
        .centroid_o    (centroid[q])
    );

    aq_track_qubit u_state (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .enable_i         (cfg_i[q].track_enable),
        .reload_i         (reload_i[q]),
        .host_set_i       (host_set),
        .shot_start_i     (shot_start_i[q]),
        .done_i           (done && done_qubit == qubit_id_t'(q)),
        .done_generation_i(done_generation),
        .done_set_i       (done_set),
        .done_alarm_i     (done_alarm),
        .running_o        (running[q]),
        .coef_o           (coef_o[q]),
        .epoch_o          (epoch_o[q]),
        .generation_o     (generation[q]),
        .alarm_o          (alarm_o[q]),
        .kind_o           (kind[q]),
        .alarm_event_o    (alarm_event_o[q])
    );

    assign status_o[q].generation = generation[q];
    assign status_o[q].epoch = epoch_o[q];
    assign status_o[q].kind = kind[q];
    assign status_o[q].alarm = alarm_o[q];
    assign status_o[q].running = running[q];
  end

  // Read of the qubit whose slot starts in this cycle
  qubit_id_t slot;
  logic      slot_start;

  assign slot = now_i[SlotHigh:SlotLow];
  assign slot_start = now_i[SlotLow-1:0] == '0;

  logic                           read;
  track_gen_t                     read_generation;
  centroid_t  [NUM_CENTROIDS-1:0] read_centroid;
  qubit_cfg_t                     read_cfg;

  always_comb begin
    read            = 1'b0;
    read_generation = '0;
    read_centroid   = '0;
    read_cfg        = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (slot == qubit_id_t'(q)) begin
        read            = slot_start && running[q];
        read_generation = generation[q];
        read_centroid   = centroid[q];
        read_cfg        = cfg_i[q];
      end
    end
  end

  aq_track_boundary u_boundary (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .read_i           (read),
      .read_qubit_i     (slot),
      .read_generation_i(read_generation),
      .read_centroid_i  (read_centroid),
      .read_cfg_i       (read_cfg),
      .done_o           (done),
      .done_qubit_o     (done_qubit),
      .done_generation_o(done_generation),
      .done_set_o       (done_set),
      .done_alarm_o     (done_alarm)
  );

  // Snapshot of one qubit, all from the request cycle
  track_snap_t snap;
  track_snap_t snap_q;

  always_comb begin
    snap          = '0;
    snap.qubit    = snap_qubit_i;
    snap.time_low = now_i[31:0];
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (snap_qubit_i == qubit_id_t'(q)) begin
        snap.boundaries = coef_o[q];
        snap.centroid   = centroid[q];
        snap.status     = status_o[q];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (snap_valid_i) begin
      snap_q <= snap;
    end
  end

  assign snap_o = snap_q;

  // Assertions
  `AQ_ASSERT_KNOWN(a_inputs_known, {reload_i, shot_start_i, result_valid_i, snap_valid_i}, clk_i,
                   rst_ni)
  `AQ_ASSERT_KNOWN(a_now_known, now_i, clk_i, rst_ni)
  `AQ_ASSERT(a_snap_qubit, snap_valid_i |-> 32'(snap_qubit_i) < NUM_QUBITS, clk_i, rst_ni)
  `AQ_ASSERT(a_snap_known, snap_valid_i |=> !$isunknown(snap_o), clk_i, rst_ni)

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_assert_qubit
    // Every running qubit is read in its slot, and only there
    `AQ_ASSERT(a_read_in_slot, slot_start && slot == qubit_id_t'(q) && running[q] |-> read, clk_i,
               rst_ni)
    `AQ_ASSERT(a_read_slot_only,
               read && slot == qubit_id_t'(q) |->
               now_i[SlotHigh:0] == (SlotHigh + 1)'(q * TRACK_SLOT) && running[q],
               clk_i, rst_ni)
    `AQ_ASSERT(a_reload_config_known, reload_i[q] |-> !$isunknown(cfg_i[q]), clk_i, rst_ni)
    `AQ_COVER(c_read, read && slot == qubit_id_t'(q), clk_i, rst_ni)
  end

endmodule
