// Tracked boundary sets reach the discriminator only at shot starts and with the current generation

`include "aq_assert.svh"

module fv_tracker
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 2
) (
    input logic                       clk_i,
    input time_t                      now_i,
    input qubit_cfg_t [NUM_QUBITS-1:0] cfg_i,
    input logic       [NUM_QUBITS-1:0] reload_i,
    input logic       [NUM_QUBITS-1:0] shot_start_i,
    input logic       [NUM_QUBITS-1:0] result_valid_i,
    input result_t    [NUM_QUBITS-1:0] result_i,
    input logic                       snap_valid_i,
    input qubit_id_t                  snap_qubit_i
);

  localparam int unsigned PeriodWidth = $clog2(TRACK_PERIOD);
  localparam int unsigned AgeWidth = $clog2(TRACK_SET_LATENCY + 1);
  localparam int unsigned ShotDelay = TRACK_APPLY_DELAY + 1;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // Unit under proof
  boundary_set_t [NUM_QUBITS-1:0] coef;
  track_epoch_t  [NUM_QUBITS-1:0] epoch;
  logic          [NUM_QUBITS-1:0] alarm;
  logic          [NUM_QUBITS-1:0] alarm_event;
  track_status_t [NUM_QUBITS-1:0] status;
  track_snap_t                    snap;

  aq_tracker #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_tracker (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (now_i),
      .cfg_i         (cfg_i),
      .reload_i      (reload_i),
      .shot_start_i  (shot_start_i),
      .result_valid_i(result_valid_i),
      .result_i      (result_i),
      .coef_o        (coef),
      .epoch_o       (epoch),
      .alarm_o       (alarm),
      .alarm_event_o (alarm_event),
      .status_o      (status),
      .snap_valid_i  (snap_valid_i),
      .snap_qubit_i  (snap_qubit_i),
      .snap_o        (snap)
  );

  // Completed sets at the boundary unit's output. The sby script cuts these signals, so every
  // completed set carries free coefficients and alarm kinds.
  logic          done_valid;
  qubit_id_t     done_qubit;
  boundary_set_t done_set;
  track_alarm_t  done_kind;

  assign done_valid = u_tracker.done;
  assign done_qubit = u_tracker.done_qubit;
  assign done_set   = u_tracker.done_set;
  assign done_kind  = u_tracker.done_alarm;

  // Environment
  function automatic boundary_set_t host_set(qubit_cfg_t cfg);
    return '{a: cfg.disc_a, b: cfg.disc_b, c: cfg.disc_c};
  endfunction

  time_t now_q;
  logic [NUM_QUBITS-1:0] enable_q;
  boundary_set_t [NUM_QUBITS-1:0] host_q;

  always_ff @(posedge clk_i) begin
    now_q <= now_i;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      enable_q[q] <= cfg_i[q].track_enable;
      host_q[q] <= host_set(cfg_i[q]);
    end
  end

  // NOW counts up from any value. The tracking enable and the host's coefficients change only in
  // a reload cycle, and hold their reset value of zero until then. The other fields of the active
  // set are free, because they reach only the centroids and the set data that the sby script cuts.
  always_comb begin
    if (rst_ni) begin
      assume (now_i == now_q + 1'b1);
      for (int q = 0; q < NUM_QUBITS; q++) begin
        if (cfg_i[q].track_enable != enable_q[q] || host_set(cfg_i[q]) != host_q[q]) begin
          assume (reload_i[q]);
        end
      end
    end else begin
      assume (reload_i == '0 && shot_start_i == '0 && result_valid_i == '0 && !snap_valid_i);
      for (int q = 0; q < NUM_QUBITS; q++) begin
        assume (!cfg_i[q].track_enable && host_set(cfg_i[q]) == '0);
      end
    end
  end

  // Model of the tracking rules, one qubit each
  typedef struct packed {
    track_gen_t generation;
    track_epoch_t epoch;
    boundary_set_t coef;
    logic set_pending;
    boundary_set_t set;
    logic alarm_pending;
    track_alarm_t kind_pending;
    logic alarm;
    track_alarm_t kind;
    logic alarm_event;
  } model_t;

  // The last read of a qubit while its set is in the boundary unit, with the cycles since the read
  // and whether a reload has come since
  typedef struct packed {
    logic valid;
    logic stale;
    track_gen_t generation;
    logic [AgeWidth-1:0] age;
  } read_t;

  // The last completed set of a qubit: kept and no reload since (current), and applied
  typedef struct packed {
    logic valid;
    logic current;
    logic applied;
    track_gen_t generation;
  } done_t;

  model_t [NUM_QUBITS-1:0] model_q;
  model_t [NUM_QUBITS-1:0] model_d;
  read_t [NUM_QUBITS-1:0] read_q;
  read_t [NUM_QUBITS-1:0] read_d;
  done_t [NUM_QUBITS-1:0] done_q;
  done_t [NUM_QUBITS-1:0] done_d;
  logic [NUM_QUBITS-1:0] running;
  logic [NUM_QUBITS-1:0] read;
  logic [NUM_QUBITS-1:0] complete;
  logic [NUM_QUBITS-1:0] kept;
  logic [NUM_QUBITS-1:0] apply;
  logic [NUM_QUBITS-1:0][ShotDelay:1] shot_q;

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      running[q] = cfg_i[q].track_enable && !model_q[q].alarm_pending && !model_q[q].alarm;
      read[q] = running[q] && now_i[PeriodWidth-1:0] == PeriodWidth'(q * TRACK_SLOT);
      complete[q] = read_q[q].valid && read_q[q].age == AgeWidth'(TRACK_SET_LATENCY);
      kept[q] = complete[q] && !read_q[q].stale && !reload_i[q];
      apply[q] = shot_q[q][TRACK_APPLY_DELAY] && !reload_i[q];
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      model_d[q] = model_q[q];
      model_d[q].alarm_event = 1'b0;
      done_d[q] = done_q[q];
      if (reload_i[q]) begin
        model_d[q].generation = model_q[q].generation + 1'b1;
        model_d[q].coef = host_set(cfg_i[q]);
        model_d[q].set_pending = 1'b0;
        model_d[q].alarm_pending = 1'b0;
        model_d[q].alarm = 1'b0;
        model_d[q].kind = '0;
        done_d[q].current = 1'b0;
      end else if (apply[q]) begin
        if (model_q[q].alarm_pending) begin
          model_d[q].alarm = 1'b1;
          model_d[q].kind = model_q[q].kind_pending;
          model_d[q].alarm_event = 1'b1;
          model_d[q].alarm_pending = 1'b0;
          model_d[q].set_pending = 1'b0;
          done_d[q].applied = 1'b1;
        end else if (model_q[q].set_pending) begin
          model_d[q].coef = model_q[q].set;
          model_d[q].epoch = model_q[q].epoch + 1'b1;
          model_d[q].set_pending = 1'b0;
          done_d[q].applied = 1'b1;
        end
      end

      // a set completing in an apply cycle is pending only from the next cycle
      if (kept[q]) begin
        if (done_kind != '0) begin
          model_d[q].alarm_pending = 1'b1;
          model_d[q].kind_pending = done_kind;
          model_d[q].set_pending = 1'b0;
        end else begin
          model_d[q].set_pending = 1'b1;
          model_d[q].set = done_set;
        end
      end
      if (complete[q]) begin
        done_d[q] = '{valid: 1'b1, current: kept[q], applied: 1'b0,
                      generation: read_q[q].generation};
      end

      read_d[q] = read_q[q];
      if (read[q]) begin
        read_d[q] = '{valid: 1'b1, stale: reload_i[q], generation: model_q[q].generation, age: 1};
      end else if (complete[q]) begin
        read_d[q].valid = 1'b0;
      end else if (read_q[q].valid) begin
        read_d[q].age = read_q[q].age + 1'b1;
        read_d[q].stale = read_q[q].stale || reload_i[q];
      end
    end
  end

  // Outputs one cycle ago and whether the set applied then was current
  boundary_set_t [NUM_QUBITS-1:0] coef_q;
  track_epoch_t [NUM_QUBITS-1:0] epoch_q;
  logic [NUM_QUBITS-1:0] reload_q;
  logic [NUM_QUBITS-1:0] current_q;

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (!rst_ni) begin
        model_q[q] <= '0;
        read_q[q] <= '0;
        done_q[q] <= '0;
        shot_q[q] <= '0;
      end else begin
        model_q[q] <= model_d[q];
        read_q[q] <= read_d[q];
        done_q[q] <= done_d[q];
        shot_q[q] <= {shot_q[q][ShotDelay-1:1], shot_start_i[q]};
      end
      current_q[q] <= done_q[q].valid && done_q[q].current && !done_q[q].applied
          && done_q[q].generation == model_q[q].generation;
    end
    coef_q   <= coef;
    epoch_q  <= epoch;
    reload_q <= reload_i;
  end

  // Properties
  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_qubit
    always_comb begin
      if (rst_ni) begin
        // the coefficients change only in G + 1 of a reload, to the host's set, or in c + 3 of a
        // shot start, together with the epoch
        if (coef[q] != coef_q[q]) begin
          a_coef_cycle :
          assert (reload_q[q] || (shot_q[q][ShotDelay] && epoch[q] == epoch_q[q] + 1'b1));
        end
        if (reload_q[q]) begin
          a_host_set : assert (coef[q] == host_q[q]);
        end

        // a tracked set is applied in c + 2 of a shot start without a reload, and only if it is the
        // last completed set, kept and read with the qubit's generation of the apply cycle, and
        // not applied before
        if (epoch[q] != epoch_q[q]) begin
          a_apply_cycle :
          assert (shot_q[q][ShotDelay] && !reload_q[q] && epoch[q] == epoch_q[q] + 1'b1);
          a_current : assert (current_q[q]);
        end

        // a set completes exactly TRACK_SET_LATENCY after its read
        if (complete[q]) begin
          a_complete : assert (done_valid && done_qubit == qubit_id_t'(q));
        end

        // the outputs follow the model
        a_coef : assert (coef[q] == model_q[q].coef);
        a_epoch : assert (epoch[q] == model_q[q].epoch);
        a_alarm : assert (alarm[q] == model_q[q].alarm && alarm_event[q] == model_q[q].alarm_event);
        a_status :
        assert (status[q].generation == model_q[q].generation
            && status[q].epoch == model_q[q].epoch && status[q].alarm == model_q[q].alarm
            && status[q].kind == model_q[q].kind && status[q].running == running[q]);
      end
    end
  end

  always_comb begin
    if (rst_ni && done_valid) begin
      a_done_read : assert (complete != '0);
    end
  end

`ifndef FV_NO_HELPERS
  // Helper invariants for induction: the boundary unit holds exactly the reads in flight, in the
  // slots that NOW gives them, and the tracker's registers hold the model's state
  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_helper
    always_comb begin
      if (rst_ni) begin
        if (read_q[q].valid) begin
          assert (read_q[q].age >= 1 && read_q[q].age <= AgeWidth'(TRACK_SET_LATENCY));
          assert (now_i[PeriodWidth-1:0]
              == PeriodWidth'(q * TRACK_SLOT) + PeriodWidth'(read_q[q].age));
          assert (read_q[q].stale == (read_q[q].generation != model_q[q].generation));
          assert (track_gen_t'(model_q[q].generation - read_q[q].generation)
              <= track_gen_t'(read_q[q].age));
          assert (!model_q[q].alarm_pending && !model_q[q].alarm);
          if (read_q[q].stale) begin
            assert (!model_q[q].set_pending);
          end
        end
        if (model_q[q].set_pending || model_q[q].alarm_pending) begin
          assert (done_q[q].valid && done_q[q].current && !done_q[q].applied
              && done_q[q].generation == model_q[q].generation);
        end
        assert (!(model_q[q].set_pending && model_q[q].alarm_pending));
        if (!model_q[q].alarm) begin
          assert (model_q[q].kind == '0);
        end
        assert (u_tracker.g_qubit[q].u_state.generation_q == model_q[q].generation);
        assert (u_tracker.g_qubit[q].u_state.epoch_q == model_q[q].epoch);
        assert (u_tracker.g_qubit[q].u_state.coef_q == model_q[q].coef);
        assert (u_tracker.g_qubit[q].u_state.pending_q == model_q[q].set_pending);
        if (model_q[q].set_pending) begin
          assert (u_tracker.g_qubit[q].u_state.pending_set_q == model_q[q].set);
        end
        assert (u_tracker.g_qubit[q].u_state.pending_alarm_q == model_q[q].alarm_pending);
        if (model_q[q].alarm_pending) begin
          assert (u_tracker.g_qubit[q].u_state.pending_kind_q == model_q[q].kind_pending);
        end
        assert (u_tracker.g_qubit[q].u_state.alarm_q == model_q[q].alarm);
        assert (u_tracker.g_qubit[q].u_state.kind_q == model_q[q].kind);
        assert (u_tracker.g_qubit[q].u_state.event_q == model_q[q].alarm_event);
        for (int k = 1; k <= TRACK_APPLY_DELAY; k++) begin
          assert (u_tracker.g_qubit[q].u_state.start_q[k-1] == shot_q[q][k]);
        end
        if (read_q[q].valid) begin
          assert (u_tracker.u_boundary.busy_q
              && u_tracker.u_boundary.age_q == read_q[q].age
              && u_tracker.u_boundary.qubit_q == qubit_id_t'(q)
              && u_tracker.u_boundary.generation_q == read_q[q].generation);
        end
      end
    end
  end

  // the boundary unit is busy only with a read of the model
  logic in_flight;

  always_comb begin
    in_flight = 1'b0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      in_flight |= read_q[q].valid;
    end
    if (rst_ni) begin
      assert (u_tracker.u_boundary.busy_q == in_flight);
    end
  end
`endif

  // Reach: a tracked set applied on each qubit, a set that a reload in its flight drops, a reload
  // that meets a pending set in the apply cycle or just before it, and an alarm applied
  logic [NUM_QUBITS-1:0] dropped_q;
  logic [NUM_QUBITS-1:0] reload_met_q;

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (!rst_ni) begin
        dropped_q[q] <= 1'b0;
      end else if (complete[q] && read_q[q].stale) begin
        dropped_q[q] <= 1'b1;
      end
      reload_met_q[q] <= rst_ni && reload_i[q] && model_q[q].set_pending;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_applied_0 : cover (epoch[0] != epoch_q[0] && coef[0] != coef_q[0]);
      c_applied_1 : cover (epoch[NUM_QUBITS-1] != epoch_q[NUM_QUBITS-1]);
      c_dropped : cover (dropped_q[0] && apply[0]);
      c_host_wins : cover (model_q[0].set_pending && shot_q[0][TRACK_APPLY_DELAY] && reload_i[0]);
      c_reload_drops : cover (reload_met_q[0] && apply[0]);
      c_alarm : cover (alarm_event[0]);
    end
  end

endmodule
