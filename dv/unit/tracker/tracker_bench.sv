// Stimulus, reference model and checks of aq_tracker at one build size

module tracker_bench
  import aq_pkg::*;
  import tracker_ref_pkg::*;
#(
    parameter int NUM_QUBITS = 16,
    parameter int RANDOM_CYCLES = 60000
) (
    output bit done_o,
    output int errors_o
);

  localparam int Period = TRACK_PERIOD;
  localparam int Slot = TRACK_SLOT;
  localparam int Latency = TRACK_SET_LATENCY;
  localparam int UpdateDepth = TRACK_UPDATE_DEPTH;
  localparam int ApplyDelay = TRACK_APPLY_DELAY;
  localparam int MaxShift = IQ_WIDTH + 1 - COEF_WIDTH;
  localparam int MaxCycles = 2000000;
  localparam longint IqMin = -(longint'(1) <<< (IQ_WIDTH - 1));
  localparam longint IqMax = (longint'(1) <<< (IQ_WIDTH - 1)) - 1;

  logic clk = 1'b0;
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n = 1'b0;
  /* verilator lint_on SYNCASYNCNET */

  always #1 clk = ~clk;

  time_t                          now;
  qubit_cfg_t    [NUM_QUBITS-1:0] cfg;
  logic          [NUM_QUBITS-1:0] reload;
  logic          [NUM_QUBITS-1:0] shot_start;
  logic          [NUM_QUBITS-1:0] result_valid;
  result_t       [NUM_QUBITS-1:0] result;
  boundary_set_t [NUM_QUBITS-1:0] coef;
  track_epoch_t  [NUM_QUBITS-1:0] epoch;
  logic          [NUM_QUBITS-1:0] alarm;
  logic          [NUM_QUBITS-1:0] alarm_event;
  track_status_t [NUM_QUBITS-1:0] status;
  logic                           snap_valid;
  qubit_id_t                      snap_qubit;
  track_snap_t                    snap;

  aq_tracker #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .now_i         (now),
      .cfg_i         (cfg),
      .reload_i      (reload),
      .shot_start_i  (shot_start),
      .result_valid_i(result_valid),
      .result_i      (result),
      .coef_o        (coef),
      .epoch_o       (epoch),
      .alarm_o       (alarm),
      .alarm_event_o (alarm_event),
      .status_o      (status),
      .snap_valid_i  (snap_valid),
      .snap_qubit_i  (snap_qubit),
      .snap_o        (snap)
  );

  // Cycle count and watchdog
  longint cycle = 0;
  int errors = 0;
  int checks = 0;

  task automatic expect_true(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 40) begin
        $error("%0d qubits, cycle %0d: %s", NUM_QUBITS, cycle, what);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference model, written from the specification. Its state is the state in the current cycle.
  //
  // A result taken in cycle t moves the centroid of its class from t + UpdateDepth if, in t, tracking runs,
  // the length matches and the state is a class without ADC fault. A reload in G sets the
  // centroids to the references, the coefficients to the host's, steps the generation and clears
  // what is pending and active, all from G + 1, and drops every update not yet visible in G + 1.
  // A qubit is read in r when NOW mod 1024 = q x 64 and it runs in r; its set is complete in
  // r + 40 and kept when no reload of the qubit falls in r to r + 40. A kept set is pending, or a
  // pending alarm, from r + 41. A shot start in c applies in c + 2: a reload in c + 2 wins, else a
  // pending alarm becomes active from c + 3 with its event in c + 3, else a pending set is used
  // from c + 3 and the epoch steps. A snapshot request in s shows the state of s from s + 1.

  typedef struct {
    longint due;
    int     state;
    longint value_i;
    longint value_q;
  } update_t;

  typedef struct {
    int            qubit;
    longint        read;
    bit            killed;
    boundary_set_t set;
    track_alarm_t  alarm;
  } flight_t;

  longint        m_centroid_i         [   NUM_QUBITS] [NUM_CENTROIDS];
  longint        m_centroid_q         [   NUM_QUBITS] [NUM_CENTROIDS];
  int            m_generation         [   NUM_QUBITS];
  int            m_epoch              [   NUM_QUBITS];
  boundary_set_t m_coef               [   NUM_QUBITS];
  bit            m_pending            [   NUM_QUBITS];
  boundary_set_t m_pending_set        [   NUM_QUBITS];
  bit            m_pending_alarm      [   NUM_QUBITS];
  track_alarm_t  m_pending_kind       [   NUM_QUBITS];
  bit            m_alarm              [   NUM_QUBITS];
  track_alarm_t  m_kind               [   NUM_QUBITS];
  bit            m_event              [   NUM_QUBITS];
  bit            m_start_1            [   NUM_QUBITS];
  bit            m_start_2            [   NUM_QUBITS];
  update_t       m_updates            [   NUM_QUBITS] [            $];
  flight_t       m_flights            [            $];
  track_snap_t   m_snap;

  // What the run has seen, so a run that covers nothing fails
  int            seen_take            [           16] [            2];
  int            seen_round           [           16];
  int            seen_class           [NUM_CENTROIDS];
  int            seen_drop_update;
  int            seen_all_take;
  int            seen_read            [   NUM_QUBITS];
  int            seen_kept;
  int            seen_killed;
  int            seen_apply_set;
  int            seen_apply_alarm;
  int            seen_host_wins;
  int            seen_kind            [            3];
  int            seen_epoch_wrap;
  int            seen_generation_wrap;
  int            seen_p               [ MaxShift + 1];
  int            seen_saturate_high;
  int            seen_saturate_low;
  int            seen_shift_zero;
  int            seen_shift_max;
  int            seen_snap;
  int            seen_replace;
  int            seen_alarm_over_set;

  function automatic bit m_running(int q);
    return cfg[q].track_enable && !m_pending_alarm[q] && !m_alarm[q];
  endfunction

  function automatic track_status_t m_status(int q);
    track_status_t value;
    value.generation = track_gen_t'(m_generation[q]);
    value.epoch = track_epoch_t'(m_epoch[q]);
    value.kind = m_kind[q];
    value.alarm = m_alarm[q];
    value.running = m_running(q);
    return value;
  endfunction

  function automatic string set_text(boundary_set_t set);
    return $sformatf(
        "a %0d %0d %0d b %0d %0d %0d c %0d %0d %0d",
        set.a[0],
        set.a[1],
        set.a[2],
        set.b[0],
        set.b[1],
        set.b[2],
        set.c[0],
        set.c[1],
        set.c[2]
    );
  endfunction

  task automatic m_reset();
    for (int q = 0; q < NUM_QUBITS; q++) begin
      for (int j = 0; j < NUM_CENTROIDS; j++) begin
        m_centroid_i[q][j] = 0;
        m_centroid_q[q][j] = 0;
      end
      m_generation[q] = 0;
      m_epoch[q] = 0;
      m_coef[q] = '0;
      m_pending[q] = 1'b0;
      m_pending_set[q] = '0;
      m_pending_alarm[q] = 1'b0;
      m_pending_kind[q] = '0;
      m_alarm[q] = 1'b0;
      m_kind[q] = '0;
      m_event[q] = 1'b0;
      m_start_1[q] = 1'b0;
      m_start_2[q] = 1'b0;
      m_updates[q].delete();
    end
    m_flights.delete();
    m_snap = '0;
  endtask

  task automatic compare_outputs();
    for (int q = 0; q < NUM_QUBITS; q++) begin
      checks++;
      if (coef[q] !== m_coef[q] || epoch[q] !== track_epoch_t'(m_epoch[q])
          || alarm[q] !== m_alarm[q] || alarm_event[q] !== m_event[q]
          || status[q] !== m_status(
              q
          )) begin
        errors++;
        if (errors <= 40) begin
          $error(
              "%0d qubits, cycle %0d, qubit %0d: coef %s epoch %0d alarm %b event %b status %h, %s",
              NUM_QUBITS, cycle, q, set_text(coef[q]), epoch[q], alarm[q], alarm_event[q],
              status[q], $sformatf("expected coef %s epoch %0d alarm %b event %b status %h",
                                   set_text(m_coef[q]), m_epoch[q], m_alarm[q], m_event[q],
                                   m_status(q)));
        end
      end
    end
    checks++;
    if (snap !== m_snap) begin
      errors++;
      if (errors <= 40) begin
        $error("%0d qubits, cycle %0d: snapshot %h, expected %h", NUM_QUBITS, cycle, snap, m_snap);
      end
    end
  endtask

  // Set of a read, with the coverage of its recipe
  function automatic flight_t m_read(int q);
    flight_t     flight;
    set_result_t computed;
    longint      centroid_i[NUM_CENTROIDS];
    longint      centroid_q[NUM_CENTROIDS];
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      centroid_i[j] = m_centroid_i[q][j];
      centroid_q[j] = m_centroid_q[q][j];
    end
    computed = boundary_set(centroid_i, centroid_q, cfg[q]);
    flight.qubit = q;
    flight.read = cycle;
    flight.killed = 1'b0;
    flight.set = computed.set;
    flight.alarm = computed.alarm;
    for (int k = 0; k < NUM_BOUNDARIES; k++) begin
      seen_p[computed.line[k].p]++;
      if (computed.line[k].c > CoefMax) seen_saturate_high++;
      if (computed.line[k].c < CoefMin) seen_saturate_low++;
    end
    if (cfg[q].disc_shift == 0) seen_shift_zero++;
    if (cfg[q].disc_shift == '1) seen_shift_max++;
    return flight;
  endfunction

  task automatic model_step();
    int      slot;
    bit      done;
    flight_t finished;
    int      takes;

    compare_outputs();

    // Snapshot of this cycle
    if (snap_valid) begin
      automatic int q = int'(snap_qubit);
      m_snap.boundaries = m_coef[q];
      for (int j = 0; j < NUM_CENTROIDS; j++) begin
        m_snap.centroid[j].i = iq_t'(m_centroid_i[q][j]);
        m_snap.centroid[j].q = iq_t'(m_centroid_q[q][j]);
      end
      m_snap.time_low = now[31:0];
      m_snap.status = m_status(q);
      m_snap.qubit = snap_qubit;
      seen_snap++;
    end

    // Read of this cycle's slot
    slot = int'((now % Period) / Slot);
    if (now % Slot == 0 && slot < NUM_QUBITS && m_running(slot)) begin
      m_flights.push_back(m_read(slot));
      seen_read[slot]++;
    end

    // A reload anywhere from the read to the completion drops the set
    foreach (m_flights[n]) begin
      if (reload[m_flights[n].qubit]) begin
        m_flights[n].killed = 1'b1;
      end
    end
    done = 1'b0;
    if (m_flights.size() != 0 && m_flights[0].read + Latency == cycle) begin
      finished = m_flights.pop_front();
      if (finished.killed) begin
        seen_killed++;
      end else begin
        done = 1'b1;
        seen_kept++;
      end
    end

    takes = 0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      automatic bit apply = m_start_2[q];
      automatic bit event_next = 1'b0;

      // Result taken in this cycle
      if (result_valid[q] && m_running(
              q
          ) && result[q].length == cfg[q].track_length && result[q].physical != STATE_AMBIGUOUS &&
              !result[q].adc_fault) begin
        automatic int j = int'(result[q].physical);
        automatic int k = int'(cfg[q].track_shift);
        automatic longint x_i = longint'(result[q].i);
        automatic longint x_q = longint'(result[q].q);
        automatic update_t update;
        update.due = cycle + UpdateDepth;
        update.state = j;
        update.value_i = moved(m_centroid_i[q][j], x_i, k);
        update.value_q = moved(m_centroid_q[q][j], x_q, k);
        m_updates[q].push_back(update);
        takes++;
        seen_class[j]++;
        if (x_i != m_centroid_i[q][j]) begin
          seen_take[k][x_i>m_centroid_i[q][j]]++;
        end
        if (k != 0 && update.value_i - m_centroid_i[q][j] != floor_div(
                x_i - m_centroid_i[q][j], k
            )) begin
          seen_round[k]++;
        end
      end

      if (reload[q]) begin
        if (m_updates[q].size() != 0) begin
          seen_drop_update++;
        end
        m_updates[q].delete();
        for (int j = 0; j < NUM_CENTROIDS; j++) begin
          m_centroid_i[q][j] = longint'(cfg[q].track_ref[j].i);
          m_centroid_q[q][j] = longint'(cfg[q].track_ref[j].q);
        end
        m_coef[q].a = cfg[q].disc_a;
        m_coef[q].b = cfg[q].disc_b;
        m_coef[q].c = cfg[q].disc_c;
        if (apply && (m_pending[q] || m_pending_alarm[q])) begin
          seen_host_wins++;
        end
        if (m_generation[q] == 255) begin
          seen_generation_wrap++;
        end
        m_generation[q] = (m_generation[q] + 1) % 256;
        m_pending[q] = 1'b0;
        m_pending_alarm[q] = 1'b0;
        m_alarm[q] = 1'b0;
        m_kind[q] = '0;
      end else begin
        while (m_updates[q].size() != 0 && m_updates[q][0].due == cycle + 1) begin
          automatic update_t update = m_updates[q].pop_front();
          m_centroid_i[q][update.state] = update.value_i;
          m_centroid_q[q][update.state] = update.value_q;
        end
        if (apply && m_pending_alarm[q]) begin
          m_alarm[q] = 1'b1;
          m_kind[q] = m_pending_kind[q];
          m_pending_alarm[q] = 1'b0;
          m_pending[q] = 1'b0;
          event_next = 1'b1;
          seen_apply_alarm++;
          for (int n = 0; n < 3; n++) begin
            if (m_kind[q][n]) seen_kind[n]++;
          end
        end else if (apply && m_pending[q]) begin
          m_coef[q] = m_pending_set[q];
          if (m_epoch[q] == 255) begin
            seen_epoch_wrap++;
          end
          m_epoch[q]   = (m_epoch[q] + 1) % 256;
          m_pending[q] = 1'b0;
          seen_apply_set++;
        end
        if (done && finished.qubit == q) begin
          if (m_pending[q]) begin
            if (finished.alarm != '0) seen_alarm_over_set++;
            else seen_replace++;
          end
          if (finished.alarm != '0) begin
            m_pending_alarm[q] = 1'b1;
            m_pending_kind[q] = finished.alarm;
            m_pending[q] = 1'b0;
          end else begin
            m_pending[q] = 1'b1;
            m_pending_set[q] = finished.set;
          end
        end
      end

      m_event[q]   = event_next;
      m_start_2[q] = m_start_1[q];
      m_start_1[q] = shot_start[q];
    end
    if (takes == NUM_QUBITS) begin
      seen_all_take++;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cycle and stimulus helpers. Inputs are set after the falling edge, the model runs and checks
  // just before the rising edge, and one-shot inputs clear after it.

  longint last_result[NUM_QUBITS];

  task automatic step();
    #0.5;
    model_step();
    @(negedge clk);
    cycle++;
    if (cycle > MaxCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", MaxCycles);
    end
    now = now + 1'b1;
    reload = '0;
    shot_start = '0;
    result_valid = '0;
    snap_valid = 1'b0;
    #0.05;
  endtask

  task automatic steps(input int n);
    repeat (n) step();
  endtask

  // Cycle in which the current NOW reaches the next start of qubit q's slot
  function automatic longint next_slot(int q);
    longint offset;
    offset = (longint'(q * Slot) - longint'(now % Period) + Period) % Period;
    return cycle + offset;
  endfunction

  task automatic run_to(input longint target);
    while (cycle < target) begin
      step();
    end
  endtask

  task automatic do_reload(input int q, input qubit_cfg_t value);
    cfg[q] = value;
    reload[q] = 1'b1;
  endtask

  task automatic send_result(input int q, input qstate_e state, input longint value_i,
                             input longint value_q, input window_len_t length,
                             input bit fault = 1'b0);
    if (cycle - last_result[q] < MIN_WINDOW) begin
      $fatal(1, "testbench results of qubit %0d closer than %0d cycles", q, MIN_WINDOW);
    end
    result_valid[q] = 1'b1;
    // The tracker takes the physical class, so the reported class differs from it in every result
    result[q].physical = state;
    result[q].state = qstate_e'(3 - int'(state));
    result[q].i = iq_t'(value_i);
    result[q].q = iq_t'(value_q);
    result[q].length = length;
    result[q].adc_fault = fault;
    result[q].tag = meas_tag_t'($urandom);
    last_result[q] = cycle;
  endtask

  task automatic take_snapshot(input int q);
    snap_valid = 1'b1;
    snap_qubit = qubit_id_t'(q);
  endtask

  function automatic coef_t draw_coef();
    case ($urandom_range(
        0, 7
    ))
      0: return coef_t'(16'h8000);
      1: return coef_t'(16'h7fff);
      2: return '0;
      default: return coef_t'($urandom);
    endcase
  endfunction

  function automatic longint clamp(longint value);
    if (value < IqMin) return IqMin;
    if (value > IqMax) return IqMax;
    return value;
  endfunction

  // A value with equal weight on every scale, and some on the range's ends
  function automatic longint draw_offset(int max_log);
    longint magnitude;
    int     width;
    width = $urandom_range(0, max_log);
    magnitude = (longint'($urandom) << 32 | longint'($urandom)) & ((longint'(1) <<< width) - 1);
    return $urandom_range(0, 1) == 1 ? -magnitude : magnitude;
  endfunction

  function automatic longint draw_iq();
    case ($urandom_range(
        0, 9
    ))
      0: return IqMin;
      1: return IqMax;
      default: return clamp(draw_offset(32));
    endcase
  endfunction

  // Tracking settings with references spread over every scale
  function automatic qubit_cfg_t draw_cfg(input int q, input bit enable);
    qubit_cfg_t value;
    longint     base_i;
    longint     base_q;
    int         spread;
    value = '0;
    value.group = group_id_t'(q);
    value.nco_freq = $urandom;
    for (int k = 0; k < NUM_BOUNDARIES; k++) begin
      value.disc_a[k] = draw_coef();
      value.disc_b[k] = draw_coef();
      value.disc_c[k] = draw_coef();
      value.track_margin[k] = $urandom_range(0, 2) == 0 ? draw_coef() : coef_t'(draw_offset(6));
    end
    case ($urandom_range(
        0, 5
    ))
      0: value.disc_shift = '0;
      1: value.disc_shift = '1;
      default: value.disc_shift = THRESHOLD_SHIFT_WIDTH'($urandom_range(8, 31));
    endcase
    value.track_enable = enable;
    value.track_shift  = TRACK_SHIFT_WIDTH'($urandom);
    value.track_length = window_len_t'($urandom_range(0, 3) == 0 ? 64 : 16);
    case ($urandom_range(
        0, 3
    ))
      0: begin
        value.track_limit_i = '1;
        value.track_limit_q = '1;
      end
      1: begin
        value.track_limit_i = $urandom;
        value.track_limit_q = $urandom;
      end
      default: begin
        value.track_limit_i = 32'(longint'(1) <<< $urandom_range(4, 31));
        value.track_limit_q = 32'(longint'(1) <<< $urandom_range(4, 31));
      end
    endcase
    base_i = draw_iq();
    base_q = draw_iq();
    spread = $urandom_range(0, 32);
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      case ($urandom_range(
          0, 7
      ))
        0: begin
          value.track_ref[j].i = iq_t'(draw_iq());
          value.track_ref[j].q = iq_t'(draw_iq());
        end
        1: begin
          value.track_ref[j].i = iq_t'(base_i);
          value.track_ref[j].q = iq_t'(base_q);
        end
        default: begin
          value.track_ref[j].i = iq_t'(clamp(base_i + draw_offset(spread)));
          value.track_ref[j].q = iq_t'(clamp(base_q + draw_offset(spread)));
        end
      endcase
    end
    return value;
  endfunction

  // Settings whose sets never saturate or drift: centroids within a few thousand of the origin
  function automatic qubit_cfg_t calm_cfg(input int q);
    qubit_cfg_t value;
    value = draw_cfg(q, 1'b1);
    value.disc_shift = THRESHOLD_SHIFT_WIDTH'(16);
    value.track_limit_i = '1;
    value.track_limit_q = '1;
    value.track_shift = '0;
    for (int k = 0; k < NUM_BOUNDARIES; k++) begin
      value.track_margin[k] = coef_t'($urandom_range(0, 200)) - coef_t'(100);
    end
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      value.track_ref[j].i = iq_t'($urandom_range(0, 8000)) - iq_t'(4000);
      value.track_ref[j].q = iq_t'($urandom_range(0, 8000)) - iq_t'(4000);
    end
    return value;
  endfunction

  // Settings whose sets always saturate: the example of the specification at s = 0
  function automatic qubit_cfg_t saturating_cfg(input int q);
    qubit_cfg_t value;
    value = calm_cfg(q);
    value.disc_shift = '0;
    value.track_ref[0].i = iq_t'(1000);
    value.track_ref[0].q = '0;
    value.track_ref[1].i = iq_t'(3000);
    value.track_ref[1].q = '0;
    return value;
  endfunction

  function automatic set_result_t expected_set(input qubit_cfg_t value);
    longint centroid_i[NUM_CENTROIDS];
    longint centroid_q[NUM_CENTROIDS];
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      centroid_i[j] = longint'(value.track_ref[j].i);
      centroid_q[j] = longint'(value.track_ref[j].q);
    end
    return boundary_set(centroid_i, centroid_q, value);
  endfunction

  function automatic boundary_set_t host_set(input qubit_cfg_t value);
    boundary_set_t set;
    set.a = value.disc_a;
    set.b = value.disc_b;
    set.c = value.disc_c;
    return set;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Directed cases, each with checks of its own on top of the model's

  int directed_errors = 0;

  function automatic set_result_t set_with(input qubit_cfg_t value, input int state,
                                           input longint value_i, input longint value_q);
    longint centroid_i[NUM_CENTROIDS];
    longint centroid_q[NUM_CENTROIDS];
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      centroid_i[j] = longint'(value.track_ref[j].i);
      centroid_q[j] = longint'(value.track_ref[j].q);
    end
    centroid_i[state] = value_i;
    centroid_q[state] = value_q;
    return boundary_set(centroid_i, centroid_q, value);
  endfunction

  // First slot start of every qubit at least lead cycles ahead, all in one period
  function automatic longint first_slot(input int lead);
    longint start;
    start = next_slot(0);
    while (start < cycle + lead) begin
      start += Period;
    end
    return start;
  endfunction

  // Difference d of a rounding round for gain shift k
  function automatic longint round_diff(input int round, input int k);
    longint half;
    half = k == 0 ? 1 : longint'(1) <<< (k - 1);
    case (round)
      0: return 0;
      1: return 1;
      2: return -1;
      3: return half;
      4: return -half;
      5: return half - 1;
      6: return -(half - 1);
      7: return half + 1;
      8: return -(half + 1);
      9: return 3 * half;
      10: return -3 * half;
      11: return 2 * half + 1;
      default: return -(2 * half + 1);
    endcase
  endfunction

  // Every gain shift on its own qubit, k = q, with all sixteen results in one cycle
  task automatic directed_update();
    localparam int Rounds = 28;
    for (int round = 0; round < Rounds; round++) begin
      qubit_cfg_t value [NUM_QUBITS];
      int         state [NUM_QUBITS];
      longint     old_i [NUM_QUBITS];
      longint     old_q [NUM_QUBITS];
      longint     new_i [NUM_QUBITS];
      longint     new_q [NUM_QUBITS];
      longint     x_i   [NUM_QUBITS];
      longint     x_q   [NUM_QUBITS];
      int         watch;

      for (int q = 0; q < NUM_QUBITS; q++) begin
        value[q] = draw_cfg(q, 1'b1);
        value[q].track_shift = TRACK_SHIFT_WIDTH'(q);
        value[q].track_length = window_len_t'(16);
        value[q].track_limit_i = '1;
        value[q].track_limit_q = '1;
        state[q] = (round + q) % NUM_CENTROIDS;
        old_i[q] = longint'(value[q].track_ref[state[q]].i);
        old_q[q] = longint'(value[q].track_ref[state[q]].q);
        if (round == 13) begin
          old_i[q] = IqMin;
          x_i[q]   = IqMax;
          old_q[q] = IqMax;
          x_q[q]   = IqMin;
        end else if (round > 13) begin
          old_i[q] = draw_iq();
          x_i[q]   = draw_iq();
          old_q[q] = draw_iq();
          x_q[q]   = draw_iq();
        end else begin
          x_i[q] = old_i[q] + round_diff(round, q);
          x_q[q] = old_q[q] - round_diff(round, q);
          if (x_i[q] != clamp(x_i[q])) begin
            old_i[q] = 0;
            x_i[q]   = round_diff(round, q);
          end
          if (x_q[q] != clamp(x_q[q])) begin
            old_q[q] = 0;
            x_q[q]   = -round_diff(round, q);
          end
        end
        value[q].track_ref[state[q]].i = iq_t'(old_i[q]);
        value[q].track_ref[state[q]].q = iq_t'(old_q[q]);
        new_i[q] = moved(old_i[q], x_i[q], q);
        new_q[q] = moved(old_q[q], x_q[q], q);
        do_reload(q, value[q]);
      end
      step();

      for (int q = 0; q < NUM_QUBITS; q++) begin
        send_result(q, qstate_e'(state[q]), x_i[q], x_q[q], window_len_t'(16));
      end
      step();

      // The new value shows from t + UpdateDepth, not before
      watch = round % NUM_QUBITS;
      steps(UpdateDepth - 2);
      take_snapshot(watch);
      step();
      expect_true(
          snap.centroid[state[watch]].i == iq_t'(old_i[watch])
                  && snap.centroid[state[watch]].q == iq_t'(old_q[watch]),
          $sformatf("qubit %0d centroid moved before t + %0d", watch, UpdateDepth));
      for (int q = 0; q < NUM_QUBITS; q++) begin
        take_snapshot(q);
        step();
        expect_true(
            snap.centroid[state[q]].i == iq_t'(new_i[q])
                    && snap.centroid[state[q]].q == iq_t'(new_q[q]),
            $sformatf(
            "qubit %0d k %0d: centroid (%0d, %0d) after x (%0d, %0d) from (%0d, %0d)",
            q,
            q,
            snap.centroid[state[q]].i,
            snap.centroid[state[q]].q,
            x_i[q],
            x_q[q],
            old_i[q],
            old_q[q]
            ));
      end
    end
  endtask

  // Results that move nothing, and updates dropped by a reload
  task automatic directed_ignored();
    localparam int Q = 2 % NUM_QUBITS;
    qubit_cfg_t value;
    qubit_cfg_t other;
    longint     ground_i;

    value = calm_cfg(Q);
    value.track_length = window_len_t'(16);
    ground_i = longint'(value.track_ref[0].i);
    do_reload(Q, value);
    step();
    for (int kind = 0; kind < 4; kind++) begin
      case (kind)
        0: send_result(Q, STATE_GROUND, ground_i + 1234, 0, window_len_t'(17));
        1: send_result(Q, STATE_AMBIGUOUS, ground_i + 1234, 0, window_len_t'(16));
        2: send_result(Q, STATE_GROUND, ground_i + 1234, 0, window_len_t'(16), 1'b1);
        default: begin
          value.track_enable = 1'b0;
          do_reload(Q, value);
          step();
          send_result(Q, STATE_GROUND, ground_i + 1234, 0, window_len_t'(16));
        end
      endcase
      steps(UpdateDepth + 1);
      take_snapshot(Q);
      step();
      expect_true(snap.centroid[0].i == iq_t'(ground_i), $sformatf(
                  "result of kind %0d moved the centroid", kind));
    end

    // A reload in t to t + UpdateDepth - 1 drops the update of a take in t, a later one follows it
    for (int offset = 0; offset <= UpdateDepth; offset++) begin
      longint taken;
      value = calm_cfg(Q);
      value.track_length = window_len_t'(16);
      other = calm_cfg(Q);
      do_reload(Q, value);
      steps(2);
      taken = cycle;
      send_result(Q, STATE_EXCITED, 77777, -77777, window_len_t'(16));
      run_to(taken + offset);
      do_reload(Q, other);
      if (offset == UpdateDepth) begin
        take_snapshot(Q);
      end
      step();
      if (offset == UpdateDepth) begin
        expect_true(snap.centroid[1].i == iq_t'(77777), $sformatf("update of t not shown in t + %0d", UpdateDepth));
      end
      steps(4);
      take_snapshot(Q);
      step();
      expect_true(snap.centroid[1] == other.track_ref[1], $sformatf(
                  "reload %0d cycles after the take left centroid (%0d, %0d)",
                  offset,
                  snap.centroid[1].i,
                  snap.centroid[1].q
                  ));
    end

    // The generation wraps after 256 reloads, two cycles apart like APPLY writes
    for (int n = 0; n < 260; n++) begin
      do_reload(0, calm_cfg(0));
      steps(2);
    end
  endtask

  // The read takes the centroids of its own cycle, and the set is pending from r + 41
  task automatic directed_read_timing();
    localparam int Q = 5 % NUM_QUBITS;
    for (int lag = UpdateDepth; lag >= 1; lag--) begin
      qubit_cfg_t    value;
      longint        read;
      set_result_t   expect_set;
      track_epoch_t  epoch_before;
      boundary_set_t host;

      read = first_slot(40) + Q * Slot;
      value = calm_cfg(Q);
      value.track_length = window_len_t'(32);
      run_to(read - 20);
      do_reload(Q, value);
      step();

      // Taken in r - UpdateDepth it shows in r and is read, taken later it is not
      run_to(read - lag);
      send_result(Q, STATE_EXCITED, 3900, -3700, window_len_t'(32));
      if (lag == UpdateDepth) begin
        expect_set = set_with(value, 1, 3900, -3700);
      end else begin
        expect_set = expected_set(value);
      end
      expect_true(expect_set.alarm == '0, "testbench set of the read case alarms");

      // An apply in r + 40 finds nothing pending yet, one in r + 41 applies the set
      run_to(read + Latency - ApplyDelay);
      shot_start[Q] = 1'b1;
      step();
      shot_start[Q] = 1'b1;
      epoch_before = epoch[Q];
      host = coef[Q];
      run_to(read + Latency + 1);
      expect_true(epoch[Q] == epoch_before && coef[Q] == host, "set applied before r + 41");
      step();
      expect_true(
          epoch[Q] == epoch_before + 1'b1 && coef[Q] == expect_set.set, $sformatf(
          "lag %0d: applied %s, expected %s", lag, set_text(coef[Q]), set_text(expect_set.set)));
      if (lag == 1) begin
        // Tracking off: no read and nothing to apply
        value.track_enable = 1'b0;
        read = first_slot(40) + Q * Slot;
        run_to(read - 20);
        do_reload(Q, value);
        run_to(read + Latency + 5);
        shot_start[Q] = 1'b1;
        epoch_before  = epoch[Q];
        steps(ApplyDelay + 2);
        expect_true(epoch[Q] == epoch_before && !status[Q].running,
                    "set of a qubit without tracking");
      end
    end
  endtask

  // A reload in every cycle from r - 1 to r + 41 of a read, with a set or an alarm to keep
  task automatic directed_reload_read(input bit with_alarm);
    localparam int First = -1;
    localparam int Last = Latency + 1;
    for (int pass = 0; pass * NUM_QUBITS <= Last - First; pass++) begin
      longint       start;
      longint       read        [NUM_QUBITS];
      int           offset      [NUM_QUBITS];
      qubit_cfg_t   setup       [NUM_QUBITS];
      qubit_cfg_t   test        [NUM_QUBITS];
      track_epoch_t epoch_before[NUM_QUBITS];

      start = first_slot(20);
      for (int q = 0; q < NUM_QUBITS; q++) begin
        read[q]   = start + q * Slot;
        offset[q] = First + pass * NUM_QUBITS + q;
        setup[q]  = with_alarm ? saturating_cfg(q) : calm_cfg(q);
        test[q]   = with_alarm ? saturating_cfg(q) : calm_cfg(q);
      end
      while (cycle <= read[NUM_QUBITS-1] + 50) begin
        for (int q = 0; q < NUM_QUBITS; q++) begin
          automatic longint rel = cycle - read[q];
          automatic bit used = offset[q] <= Last;
          automatic bit kept = offset[q] < 0 || offset[q] > Latency;
          if (rel == -10) begin
            do_reload(q, setup[q]);
          end
          if (rel == -9) begin
            epoch_before[q] = epoch[q];
          end
          if (used && rel == offset[q]) begin
            do_reload(q, test[q]);
          end
          if (used && with_alarm && rel == Latency + 1) begin
            expect_true(status[q].running == !kept, $sformatf(
                        "reload at r + %0d: running %b in r + 41", offset[q], status[q].running));
          end
          if (rel == Latency + 2) begin
            shot_start[q] = 1'b1;
          end
          if (used && rel == Latency + 5) begin
            if (with_alarm) begin
              expect_true(alarm[q] == (offset[q] < 0), $sformatf(
                          "reload at r + %0d: alarm %b", offset[q], alarm[q]));
            end else begin
              expect_true(
                  epoch[q] == epoch_before[q] + track_epoch_t'(offset[q] < 0)
                          && coef[q] == (offset[q] < 0 ? expected_set(
                  test[q]).set : host_set(test[q])), $sformatf(
                  "reload at r + %0d: epoch %0d from %0d, coef %s",
                  offset[q],
                  epoch[q],
                  epoch_before[q],
                  set_text(
                      coef[q]
                  )
                  ));
            end
          end
        end
        step();
      end
    end
  endtask

  // A reload in every cycle from A - 4 to A + 4 of an apply A that meets a pending set or alarm
  task automatic directed_reload_apply(input bit with_alarm);
    localparam int Span = 4;
    localparam int Shot = 50;
    localparam int Apply = Shot + ApplyDelay;
    longint       start;
    longint       read        [NUM_QUBITS];
    qubit_cfg_t   setup       [NUM_QUBITS];
    qubit_cfg_t   test        [NUM_QUBITS];
    track_epoch_t epoch_before[NUM_QUBITS];

    start = first_slot(20);
    for (int q = 0; q < NUM_QUBITS; q++) begin
      read[q]  = start + q * Slot;
      setup[q] = with_alarm ? saturating_cfg(q) : calm_cfg(q);
      test[q]  = calm_cfg(q);
    end
    while (cycle <= read[2*Span] + Apply + 10) begin
      for (int q = 0; q <= 2 * Span; q++) begin
        automatic longint rel = cycle - read[q];
        automatic int offset = q - Span;
        if (rel == -10) begin
          do_reload(q, setup[q]);
        end
        if (rel == -9) begin
          epoch_before[q] = epoch[q];
        end
        if (rel == Shot) begin
          shot_start[q] = 1'b1;
        end
        if (rel == Apply + offset) begin
          do_reload(q, test[q]);
        end
        if (rel == Apply + 1) begin
          if (with_alarm) begin
            expect_true(alarm[q] == (offset > 0) && alarm_event[q] == (offset > 0), $sformatf(
                        "reload at A + %0d: alarm %b event %b", offset, alarm[q], alarm_event[q]));
          end else begin
            expect_true(
                epoch[q] == epoch_before[q] + track_epoch_t'(offset > 0)
                        && coef[q] == (offset > 0 ? expected_set(
                setup[q]).set : host_set(test[q])), $sformatf(
                "reload at A + %0d: epoch %0d from %0d, coef %s",
                offset,
                epoch[q],
                epoch_before[q],
                set_text(
                    coef[q]
                )
                ));
          end
        end
        if (rel == Apply + 2) begin
          expect_true(!alarm_event[q], "alarm event longer than one cycle");
        end
        if (rel == Apply + Span + 2) begin
          expect_true(coef[q] == host_set(test[q]
                      ) && !alarm[q] &&
                          epoch[q] == epoch_before[q] + track_epoch_t'(offset > 0 && !with_alarm),
                      $sformatf("reload at A + %0d: not the host's set at the end", offset));
        end
      end
      step();
    end
  endtask

  // Alarms of every kind, their limits, what they stop and their clearing
  task automatic directed_alarms();
    localparam int Cases = 10;
    longint       start;
    longint       read       [NUM_QUBITS];
    qubit_cfg_t   setup      [NUM_QUBITS];
    int           state      [NUM_QUBITS];
    longint       move_i     [NUM_QUBITS];
    longint       move_q     [NUM_QUBITS];
    track_alarm_t kind       [NUM_QUBITS];
    bit           check_kind [NUM_QUBITS];
    set_result_t  expect_set [NUM_QUBITS];
    track_epoch_t epoch_after[NUM_QUBITS];

    start = first_slot(30);
    for (int q = 0; q < Cases; q++) begin
      read[q] = start + q * Slot;
      setup[q] = calm_cfg(q);
      setup[q].track_length = window_len_t'(16);
      state[q] = 0;
      move_i[q] = longint'(setup[q].track_ref[0].i);
      move_q[q] = longint'(setup[q].track_ref[0].q);
      check_kind[q] = 1'b1;
      kind[q] = '0;
      case (q)
        0: begin
          setup[q].track_limit_i = 32'd1000;
          move_i[q] += 1001;
          kind[q].drift_i = 1'b1;
        end
        1: begin
          setup[q].track_limit_i = 32'd1000;
          move_i[q] += 1000;
        end
        2: begin
          setup[q].track_limit_q = 32'd1000;
          move_q[q] -= 1001;
          kind[q].drift_q = 1'b1;
        end
        3: begin
          setup[q].track_limit_q = 32'd1000;
          move_q[q] -= 1000;
        end
        4: begin
          setup[q] = saturating_cfg(q);
          setup[q].track_length = window_len_t'(16);
          move_i[q] = longint'(setup[q].track_ref[0].i);
          move_q[q] = longint'(setup[q].track_ref[0].q);
          kind[q].saturate = 1'b1;
        end
        5: begin
          setup[q] = saturating_cfg(q);
          setup[q].track_length = window_len_t'(16);
          setup[q].track_limit_i = 32'd1000;
          setup[q].track_limit_q = 32'd1000;
          move_i[q] = longint'(setup[q].track_ref[0].i) + 5000;
          move_q[q] = longint'(setup[q].track_ref[0].q) - 5000;
          kind[q] = '1;
        end
        6, 7: begin
          setup[q].disc_shift = '1;
          setup[q].track_ref[0].i = iq_t'(IqMin);
          setup[q].track_limit_i = q == 6 ? 32'hffff_fffe : 32'hffff_ffff;
          move_i[q] = IqMax;
          check_kind[q] = 1'b0;
        end
        8: begin
          setup[q].track_limit_i = '0;
          setup[q].track_limit_q = '0;
        end
        default: begin
          setup[q].track_limit_q = 32'd10;
          state[q] = 2;
          move_i[q] = longint'(setup[q].track_ref[2].i);
          move_q[q] = longint'(setup[q].track_ref[2].q) + 11;
          kind[q].drift_q = 1'b1;
        end
      endcase
      expect_set[q] = set_with(setup[q], state[q], move_i[q], move_q[q]);
      if (!check_kind[q]) begin
        kind[q] = expect_set[q].alarm;
        expect_true(kind[q].drift_i == (q == 6), "testbench drift case at the 33-bit limit");
      end
      expect_true(expect_set[q].alarm == kind[q], $sformatf(
                  "reference gives alarm %b for case %0d", expect_set[q].alarm, q));
    end

    while (cycle <= read[Cases-1] + Period + 70) begin
      for (int q = 0; q < Cases; q++) begin
        automatic longint rel = cycle - read[q];
        automatic bit raised = kind[q] != '0;
        if (rel == -20) begin
          do_reload(q, setup[q]);
        end
        if (rel == -10) begin
          send_result(q, qstate_e'(state[q]), move_i[q], move_q[q], window_len_t'(16));
        end
        if (rel == Latency) begin
          expect_true(status[q].running, $sformatf("case %0d stopped before r + 41", q));
        end
        if (rel == Latency + 1) begin
          expect_true(status[q].running == !raised, $sformatf(
                      "case %0d: running %b in r + 41", q, status[q].running));
        end
        if (rel == 45) begin
          shot_start[q] = 1'b1;
        end
        if (rel == 47) begin
          expect_true(!alarm[q], $sformatf("case %0d: alarm before c + 3", q));
        end
        if (rel == 48) begin
          expect_true(
              alarm[q] == raised && alarm_event[q] == raised
                      && status[q].alarm == raised && status[q].kind == kind[q]
                      && coef[q] == (raised ? host_set(
              setup[q]) : expect_set[q].set), $sformatf(
              "case %0d: alarm %b event %b kind %b coef %s",
              q,
              alarm[q],
              alarm_event[q],
              status[q].kind,
              set_text(
                  coef[q]
              )
              ));
        end
        if (rel == 49) begin
          epoch_after[q] = epoch[q];
          expect_true(!alarm_event[q], $sformatf("case %0d: event longer than one cycle", q));
        end
        // No centroid moves while the alarm is active
        // A result in r + 40 still moves the centroid, one in r + 41 meets the pending alarm
        if (rel == Latency + q % 2) begin
          send_result(q, qstate_e'(state[q]), move_i[q] + 7, move_q[q] - 7, window_len_t'(16));
        end
        if (rel == 60) begin
          send_result(q, qstate_e'(state[q]), 0, 0, window_len_t'(16));
        end
        if (rel == 60 + UpdateDepth) begin
          take_snapshot(q);
        end
        if (rel == 61 + UpdateDepth && raised) begin
          automatic longint shift = q % 2 == 0 ? 7 : 0;
          expect_true(
              snap.centroid[state[q]].i == iq_t'(move_i[q] + shift)
                      && snap.centroid[state[q]].q == iq_t'(move_q[q] - shift),
              $sformatf(
              "case %0d: centroid (%0d, %0d) around the alarm",
              q,
              snap.centroid[state[q]].i,
              snap.centroid[state[q]].q
              ));
        end
        // Nothing is read until the reload, which clears the alarm
        if (rel == Period + 50) begin
          expect_true(alarm[q] == raised && epoch[q] == epoch_after[q], $sformatf(
                      "case %0d: alarm or epoch changed before the reload", q));
          do_reload(q, setup[q]);
        end
        if (rel == Period + 51) begin
          expect_true(!alarm[q] && status[q].kind == '0 && status[q].running, $sformatf(
                      "case %0d: alarm not cleared by the reload", q));
        end
      end
      step();
    end
  endtask

  // Snapshot of an apply's cycle and the one after it, held until the next request
  task automatic directed_snapshot();
    localparam int Q = 7 % NUM_QUBITS;
    qubit_cfg_t    value;
    longint        read;
    set_result_t   expect_set;
    track_snap_t   held;
    track_epoch_t  epoch_before;
    boundary_set_t host;

    read = first_slot(30) + Q * Slot;
    value = calm_cfg(Q);
    value.track_length = window_len_t'(16);
    value.track_shift = TRACK_SHIFT_WIDTH'(3);
    expect_set = expected_set(value);
    host = host_set(value);
    run_to(read - 20);
    do_reload(Q, value);
    run_to(read + 50);
    epoch_before  = epoch[Q];
    shot_start[Q] = 1'b1;
    steps(ApplyDelay);
    take_snapshot(Q);
    step();
    expect_true(
        snap.boundaries == host && snap.status.epoch == epoch_before
                && snap.time_low == 32'(now - 1) && snap.qubit == qubit_id_t'(Q),
        "snapshot in the apply cycle");
    take_snapshot(Q);
    step();
    expect_true(
        snap.boundaries == expect_set.set && snap.status.epoch == epoch_before + 1'b1
                && snap.time_low == 32'(now - 1) && snap.status.running,
        "snapshot the cycle after the apply");
    held = snap;

    // The snapshot holds while the centroids move and a reload changes the qubit's set
    for (int n = 0; n < 100; n++) begin
      if (n % 4 == 0) begin
        send_result(Q, qstate_e'(n % 3), 100 * n, -100 * n, window_len_t'(16));
      end
      if (n == 10) begin
        do_reload(Q, calm_cfg(Q));
      end
      step();
      expect_true(snap == held, "snapshot changed without a request");
    end
  endtask

  // A newer set replaces a pending one, and a pending alarm drops it
  task automatic directed_pending();
    localparam int Q = 9 % NUM_QUBITS;
    qubit_cfg_t    value;
    longint        read;
    set_result_t   second;
    boundary_set_t host;
    track_epoch_t  epoch_before;

    read = first_slot(30) + Q * Slot;
    value = calm_cfg(Q);
    value.track_length = window_len_t'(16);
    run_to(read - 20);
    do_reload(Q, value);
    host = host_set(value);
    epoch_before = epoch[Q];

    // First set pending from r + 41, second from r + 1065, applied at the shot after it
    run_to(read + 100);
    send_result(Q, STATE_LEAKAGE, 2500, 2600, window_len_t'(16));
    second = set_with(value, 2, 2500, 2600);
    expect_true(second.alarm == '0 && second.set != expected_set(value).set,
                "testbench sets of the pending case");
    run_to(read + Period + Latency + 5);
    expect_true(coef[Q] == host && epoch[Q] == epoch_before, "set applied without a shot start");
    shot_start[Q] = 1'b1;
    steps(ApplyDelay + 1);
    expect_true(coef[Q] == second.set && epoch[Q] == epoch_before + 1'b1,
                "the newer pending set was not the one applied");

    // A third set waits, then an alarm set drops it and the alarm is applied alone
    run_to(read + 2 * Period + 100);
    send_result(Q, STATE_EXCITED, 1 << 30, 0, window_len_t'(16));
    run_to(read + 3 * Period + Latency + 5);
    expect_true(!status[Q].running && !alarm[Q], "alarm not pending after the third read");
    shot_start[Q] = 1'b1;
    steps(ApplyDelay + 1);
    expect_true(
        coef[Q] == second.set && epoch[Q] == epoch_before + 1'b1 && alarm[Q]
                && status[Q].kind == track_alarm_t'(3'b100),
        "pending set not dropped by the alarm");
    shot_start[Q] = 1'b1;
    steps(ApplyDelay + 1);
    expect_true(coef[Q] == second.set && epoch[Q] == epoch_before + 1'b1,
                "a set applied after the alarm");
    do_reload(Q, value);
    step();
  endtask

  // NOW skips ahead to the qubit's next slot, so 260 sets apply within a short run
  task automatic directed_epoch_wrap();
    localparam int Q = 3 % NUM_QUBITS;
    localparam int Rounds = 260;
    qubit_cfg_t   value;
    track_epoch_t epoch_before;
    int           wraps;

    int           expect_wraps;

    value = calm_cfg(Q);
    do_reload(Q, value);
    step();
    wraps = 0;
    expect_wraps = (int'(epoch[Q]) + Rounds) / 256;

    // NOW jumps only after any set in flight is complete, as the unit reads at most once a slot
    while (now % Slot <= Latency || now % Slot >= Slot - 5) begin
      step();
    end
    for (int n = 0; n < Rounds; n++) begin
      now = (now / Period + 1) * Period + Q * Slot - 5;
      epoch_before = epoch[Q];
      steps(5 + Latency + 1);
      shot_start[Q] = 1'b1;
      steps(ApplyDelay + 1);
      expect_true(epoch[Q] == epoch_before + 1'b1, $sformatf(
                  "epoch %0d after %0d", epoch[Q], epoch_before));
      if (epoch[Q] == '0) begin
        wraps++;
      end
    end
    expect_true(wraps == expect_wraps && wraps > 0, $sformatf("epoch wrapped %0d times", wraps));
  endtask

  task automatic directed();
    directed_update();
    directed_ignored();
    directed_read_timing();
    directed_reload_read(1'b0);
    directed_reload_read(1'b1);
    directed_reload_apply(1'b0);
    directed_reload_apply(1'b1);
    directed_alarms();
    directed_snapshot();
    directed_pending();
    directed_epoch_wrap();
    directed_errors = errors;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random traffic: reloads, some of them in the apply cycle of a shot start, results near the
  // centroids and now and then far away, shot starts and snapshots of any qubit

  function automatic qstate_e draw_state();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return STATE_GROUND;
      3, 4, 5: return STATE_EXCITED;
      6, 7, 8: return STATE_LEAKAGE;
      default: return STATE_AMBIGUOUS;
    endcase
  endfunction

  task automatic random_result(input int q, input bit plain);
    qstate_e     state;
    int          j;
    longint      x_i;
    longint      x_q;
    window_len_t length;
    bit          fault;
    state = plain ? qstate_e'($urandom_range(0, 2)) : draw_state();
    j = state == STATE_AMBIGUOUS ? 0 : int'(state);
    if ($urandom_range(0, 19) == 0) begin
      x_i = draw_iq();
      x_q = draw_iq();
    end else begin
      x_i = clamp(m_centroid_i[q][j] + draw_offset($urandom_range(0, 20)));
      x_q = clamp(m_centroid_q[q][j] + draw_offset($urandom_range(0, 20)));
    end
    length = cfg[q].track_length;
    if (!plain && $urandom_range(0, 7) == 0) begin
      length = window_len_t'($urandom_range(4, 80));
    end
    fault = !plain && $urandom_range(0, 19) == 0;
    send_result(q, state, x_i, x_q, length, fault);
  endtask

  // Half of the settings are wild, half keep their sets in range and drift only now and then.
  // Tame settings never raise an alarm.
  function automatic qubit_cfg_t random_cfg(input int q, input bit tame = 1'b0);
    qubit_cfg_t value;
    bit         enable;
    enable = tame || $urandom_range(0, 4) != 0;
    if (!tame && $urandom_range(0, 1) == 0) begin
      return draw_cfg(q, enable);
    end
    value = calm_cfg(q);
    value.track_enable = enable;
    value.track_shift = TRACK_SHIFT_WIDTH'($urandom);
    value.track_length = window_len_t'($urandom_range(0, 3) == 0 ? 64 : 16);
    if (!tame) begin
      value.track_limit_i = 32'(longint'(1) <<< $urandom_range(10, 31));
      value.track_limit_q = 32'(longint'(1) <<< $urandom_range(10, 31));
    end
    return value;
  endfunction

  task automatic random_run(input int cycles);
    longint reload_due[NUM_QUBITS];
    int     shot_gap  [NUM_QUBITS];
    bit     gather;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      do_reload(q, random_cfg(q));
      reload_due[q] = -1;
      shot_gap[q]   = 150;
    end
    gather = 1'b0;
    step();
    for (int n = 0; n < cycles; n++) begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        // A third of the settings come with shots rarer than the slot, so sets wait and replace
        // each other
        if (reload_due[q] == cycle || $urandom_range(0, 2999) == 0) begin
          automatic bit idle = $urandom_range(0, 2) == 0;
          do_reload(q, random_cfg(q, idle && $urandom_range(0, 1) == 0));
          shot_gap[q] = idle ? 2500 : 150;
        end
        if ($urandom_range(1, shot_gap[q]) == 1) begin
          shot_start[q] = 1'b1;
          if ($urandom_range(0, 7) == 0) begin
            reload_due[q] = cycle + ApplyDelay;
          end
        end
        if (!gather && cycle - last_result[q] >= MIN_WINDOW && $urandom_range(0, 5) == 0) begin
          random_result(q, 1'b0);
        end
      end
      // Now and then every qubit ends a window in the same cycle, as soon as all of them can, and
      // every 10,000 cycles all qubits get tame settings first so that all of them run
      if (n % 10000 == 5000) begin
        for (int q = 0; q < NUM_QUBITS; q++) begin
          do_reload(q, random_cfg(q, 1'b1));
        end
      end
      if ($urandom_range(0, 499) == 0 || n % 10000 == 5010) begin
        gather = 1'b1;
      end
      if (gather) begin
        automatic bit all_free = 1'b1;
        for (int q = 0; q < NUM_QUBITS; q++) begin
          if (cycle - last_result[q] < MIN_WINDOW) begin
            all_free = 1'b0;
          end
        end
        if (all_free) begin
          for (int q = 0; q < NUM_QUBITS; q++) begin
            random_result(q, 1'b1);
          end
          gather = 1'b0;
        end
      end
      if ($urandom_range(0, 1) == 0) begin
        take_snapshot($urandom_range(0, NUM_QUBITS - 1));
      end
      step();
    end
  endtask

  // Everything the run must have seen
  task automatic final_checks();
    bit full;
    full = NUM_QUBITS == MAX_QUBITS;
    for (int k = 0; k < 16; k++) begin
      expect_true(seen_take[k][0] > 0 && seen_take[k][1] > 0, $sformatf(
                  "no update with k = %0d in both directions", k));
      expect_true(k == 0 || seen_round[k] > 0, $sformatf("no rounded update with k = %0d", k));
    end
    for (int j = 0; j < NUM_CENTROIDS; j++) begin
      expect_true(seen_class[j] > 0, $sformatf("no update of class %0d", j));
    end
    for (int q = 0; q < NUM_QUBITS; q++) begin
      expect_true(seen_read[q] > 0, $sformatf("no read of qubit %0d", q));
    end
    for (int n = 0; n < 3; n++) begin
      expect_true(seen_kind[n] > 0, $sformatf("no applied alarm of kind bit %0d", n));
    end
    for (int p = 0; p <= MaxShift; p++) begin
      expect_true(!full || seen_p[p] > 0, $sformatf("no read boundary with p = %0d", p));
    end
    expect_true(seen_drop_update > 0, "no update dropped by a reload");
    expect_true(seen_all_take > 0, "no cycle with a take on every qubit");
    expect_true(seen_kept > 0 && seen_killed > 0, "no kept and dropped sets");
    expect_true(seen_apply_set > 0 && seen_apply_alarm > 0, "no applied set and alarm");
    expect_true(seen_host_wins > 0, "no reload meeting an apply with something pending");
    expect_true(!full || seen_epoch_wrap > 0, "no epoch wrap");
    expect_true(!full || seen_generation_wrap > 0, "no generation wrap");
    expect_true(seen_saturate_high > 0 && seen_saturate_low > 0, "no saturation on both sides");
    expect_true(seen_shift_zero > 0 && seen_shift_max > 0, "no read with s of 0 and 31");
    expect_true(seen_snap > 0, "no snapshot");
    expect_true(!full || (seen_replace > 0 && seen_alarm_over_set > 0),
                "no set or alarm completing over a pending set");
  endtask

  initial begin
    done_o = 1'b0;
    errors_o = 0;
    now = time_t'(48'h0001_2345_0000) + time_t'($urandom_range(0, Period - 1));
    cfg = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      cfg[q].group   = group_id_t'(q);
      last_result[q] = -100;
    end
    reload = '0;
    shot_start = '0;
    result_valid = '0;
    result = '0;
    snap_valid = 1'b0;
    snap_qubit = '0;
    m_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    #0.05;

    if (NUM_QUBITS == MAX_QUBITS) begin
      directed();
    end
    random_run(RANDOM_CYCLES);
    final_checks();

    $display("tracker_bench %0d qubits: %0d checks, %0d errors (%0d in directed cases), %0d cycles",
             NUM_QUBITS, checks, errors, directed_errors, cycle);
    $display("  reads %0d kept %0d dropped %0d, sets applied %0d, alarms applied %0d (%0d %0d %0d)",
             seen_kept + seen_killed, seen_kept, seen_killed, seen_apply_set, seen_apply_alarm,
             seen_kind[0], seen_kind[1], seen_kind[2]);
    $display("  host wins %0d, epoch wraps %0d, updates dropped %0d, all qubits in one cycle %0d",
             seen_host_wins, seen_epoch_wrap, seen_drop_update, seen_all_take);
    $display("  sets over a pending set %0d, alarms over a pending set %0d", seen_replace,
             seen_alarm_over_set);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
