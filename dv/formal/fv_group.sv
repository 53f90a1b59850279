// Group completion bound (PROPERTY 1) and release only after the whole group is done (PROPERTY 2)

module fv_group
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 2,
    parameter int unsigned PROPERTY   = 1
) (
    input logic                     clk_i,
    input logic    [NUM_QUBITS-1:0] running_i,
    input logic    [NUM_QUBITS-1:0] meas_valid_i,
    input logic    [NUM_QUBITS-1:0] meas_long_i,
    input logic    [NUM_QUBITS-1:0] meas_lru_i,
    input logic    [NUM_QUBITS-1:0] meas_shelve_i,
    input cause_t  [NUM_QUBITS-1:0] lane_cause_i,
    input qstate_e [NUM_QUBITS-1:0] result_state_i,
    input logic    [NUM_QUBITS-1:0] result_adc_i,
    input logic    [NUM_QUBITS-1:0] result_lost_i,
    input logic    [NUM_QUBITS-1:0] drive_fault_i,
    input logic    [NUM_QUBITS-1:0] drive_ready_i,
    input logic    [NUM_QUBITS-1:0] pulse_slot_i,
    input logic    [NUM_QUBITS-1:0] settle_i,
    input logic    [NUM_QUBITS-1:0] herald_long_i,
    input logic    [NUM_QUBITS-1:0] retry_limit_i,
    input logic    [NUM_QUBITS-1:0] herald_enable_i,
    input logic    [NUM_QUBITS-1:0] shelve_long_i,
    input logic    [NUM_QUBITS-1:0] halt_req_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // The engines use the low bits of the cycle count only
  logic [11:0] now_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 12'd1;
    end
  end

  // Members
  logic         [NUM_QUBITS-1:0] engine_arrive;
  logic         [NUM_QUBITS-1:0] lane_arrive;
  logic         [NUM_QUBITS-1:0] lane_running;
  logic         [NUM_QUBITS-1:0] release_member;
  logic         [NUM_QUBITS-1:0] halt_member;
  logic         [NUM_QUBITS-1:0] restart_member;
  logic         [NUM_QUBITS-1:0] first_ended;
  logic         [NUM_QUBITS-1:0] decided;
  logic         [NUM_QUBITS-1:0] halted;
  logic         [           7:0] age            [NUM_QUBITS];
  logic         [NUM_QUBITS-1:0] record_valid;
  record_desc_t [NUM_QUBITS-1:0] record;
  logic         [NUM_QUBITS-1:0] trig_valid;
  cause_t       [NUM_QUBITS-1:0] cause_event;
  logic         [NUM_QUBITS-1:0] busy;
  logic         [NUM_QUBITS-1:0] gave_up;
  logic         [NUM_QUBITS-1:0] exhausted;
  logic         [           5:0] round          [NUM_QUBITS];
  logic         [           2:0] limit          [NUM_QUBITS];
  logic         [NUM_QUBITS-1:0] shelved;
  cause_t       [NUM_QUBITS-1:0] causes;

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_member
    fv_member #(
        .QUBIT(q),
        .SINGLE_RESET(1'b1)
    ) u_member (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .now_i          (time_t'(now_q)),
        .running_i      (running_i[q]),
        .meas_valid_i   (meas_valid_i[q]),
        .meas_long_i    (meas_long_i[q]),
        .meas_reset_i   (1'b1),
        .meas_lru_i     (meas_lru_i[q]),
        .meas_shelve_i  (meas_shelve_i[q]),
        .shot_start_i   (1'b0),
        .shot_end_i     (1'b0),
        .lane_cause_i   (lane_cause_i[q]),
        .result_state_i (result_state_i[q]),
        .result_adc_i   (result_adc_i[q]),
        .result_lost_i  (result_lost_i[q]),
        .drive_fault_i  (drive_fault_i[q]),
        .drive_ready_i  (drive_ready_i[q]),
        .pulse_slot_i   (pulse_slot_i[q]),
        .settle_i       (settle_i[q]),
        .herald_long_i  (herald_long_i[q]),
        .retry_limit_i  (retry_limit_i[q]),
        .herald_enable_i(herald_enable_i[q]),
        .shelve_long_i  (shelve_long_i[q]),
        .release_i      (release_member[q]),
        .halt_i         (halt_member[q]),
        .restart_i      (restart_member[q]),
        .arrive_o       (engine_arrive[q]),
        .lane_arrive_o  (lane_arrive[q]),
        .record_valid_o (record_valid[q]),
        .record_o       (record[q]),
        .trig_valid_o   (trig_valid[q]),
        .cause_event_o  (cause_event[q]),
        .busy_o         (busy[q]),
        .first_ended_o  (first_ended[q]),
        .age_o          (age[q]),
        .decided_o      (decided[q]),
        .gave_up_o      (gave_up[q]),
        .exhausted_o    (exhausted[q]),
        .round_o        (round[q]),
        .limit_o        (limit[q]),
        .shelved_o      (shelved[q]),
        .causes_o       (causes[q]),
        .halted_o       (halted[q])
    );

    assign lane_running[q] = running_i[q] && !halted[q];
  end

  // Group controller, every member in group 0
  logic        [NUM_QUBITS-1:0] strobe_lose;
  logic        [NUM_QUBITS-1:0] run_member;
  logic        [NUM_QUBITS-1:0] stop_member;
  logic        [NUM_QUBITS-1:0] group_halted;
  halt_cause_e [NUM_QUBITS-1:0] group_halt_cause;
  qubit_id_t   [NUM_QUBITS-1:0] group_halt_lane;
  pc_t         [NUM_QUBITS-1:0] group_halt_pc;

  aq_group_ctrl #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_group_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .group_i        ('0),
      .run_cmd_i      ('0),
      .stop_cmd_i     ('0),
      .restart_cmd_i  ('0),
      .watchdog_i     ('0),
      .lane_arrive_i  (lane_arrive),
      .engine_arrive_i(engine_arrive),
      .lane_running_i (lane_running),
      .lane_pc_i      ('0),
      .halt_req_i     (halt_req_i & lane_running),
      .halt_cause_i   ({NUM_QUBITS{HALT_OPCODE}}),
      .halt_pc_i      ('0),
      .strobe_held_i  ('0),
      .strobe_lose_o  (strobe_lose),
      .run_o          (run_member),
      .stop_o         (stop_member),
      .restart_o      (restart_member),
      .release_o      (release_member),
      .halt_o         (halt_member),
      .halted_o       (group_halted),
      .halt_cause_o   (group_halt_cause),
      .halt_lane_o    (group_halt_lane),
      .halt_pc_o      (group_halt_pc)
  );

  // The bound needs the group to complete, so it is taken without halts
  always_comb begin
    if (PROPERTY == 1) begin
      assume (halt_req_i == '0);
    end
  end

  // Stopped lanes stay stopped
  logic [NUM_QUBITS-1:0] running_q;

  always_ff @(posedge clk_i) begin
    running_q <= running_i;
  end

  always_comb begin
    if (rst_ni) begin
      assume (running_i == running_q);
    end
  end

  // Round of each member, R' = R + D for a shelved reset
  logic [7:0] member_round[NUM_QUBITS];

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_round
    logic [7:0] slot;

    assign slot = 8'(pulse_slot_i[q]) + 8'(settle_i[q]);
    assign member_round[q] = 8'(FEEDBACK_LATENCY) + (slot == '0 ? 8'd1 : slot) + 8'(MIN_WINDOW)
        + 8'(herald_long_i[q])
        + (shelved[q] ? 8'(SHELVE_LEAD_MIN) + 8'(shelve_long_i[q]) : 8'd0);
  end

  // Property 1: E0 of the latest member, largest limit and longest round of the running members
  logic       all_ended;
  logic       any_running;
  logic [7:0] min_age;
  logic [2:0] max_limit;
  logic [7:0] max_round;
  logic [9:0] bound;
  logic       released_q;

  always_comb begin
    all_ended = 1'b1;
    any_running = 1'b0;
    min_age = 8'hff;
    max_limit = '0;
    max_round = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (running_i[q]) begin
        any_running = 1'b1;
        all_ended &= first_ended[q];
        min_age   = (age[q] < min_age) ? age[q] : min_age;
        max_limit = (3'(retry_limit_i[q]) > max_limit) ? 3'(retry_limit_i[q]) : max_limit;
        max_round = (member_round[q] > max_round) ? member_round[q] : max_round;
      end
    end
    bound = (10'(max_limit) + 10'd1) * 10'(max_round) + 10'(GROUP_MARGIN_LIMIT);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      released_q <= 1'b0;
    end else if (release_member != '0) begin
      released_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni && PROPERTY == 1) begin
      // age counts from the cycle after E0, so a release in E0 + bound is in time
      if (any_running && all_ended && !released_q) begin
        a_group_bound : assert (10'(min_age) < bound);
      end
      if (release_member != '0) begin
        a_release_together : assert (release_member == {NUM_QUBITS{1'b1}});
      end
    end
  end

  // Each member arrives n x R' + 21 cycles after its E0, with n the herald windows it used. A
  // member of this harness arrives once, before the release.
  logic [NUM_QUBITS-1:0] arrived_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= engine_arrive;
    end
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_arrival
    logic [31:0] heralds;

    assign heralds = herald_enable_i[q] ? 32'(round[q]) : 32'd0;

    always_comb begin
      if (rst_ni && PROPERTY == 1 && running_i[q] && engine_arrive[q] && !arrived_q[q]
          && !released_q) begin
        a_arrival_time : assert (first_ended[q] && 32'(age[q]) == heralds * 32'(member_round[q])
                                 + RESULT_LATENCY + ENGINE_LATENCY - 1);
      end
    end
  end

  // Property 2: a release only when every member has decided, is stopped or is halted
  always_comb begin
    if (rst_ni && PROPERTY == 2) begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        if (release_member[q]) begin
          for (int m = 0; m < NUM_QUBITS; m++) begin
            assert (decided[m] || !running_i[m] || halted[m]);
          end
        end
      end
    end
  end

`ifndef FV_NO_HELPERS
  // Helper invariants for the bound. A member's round R starts at the end of one window and ends at
  // the end of the next, and the harness predicts the age at which each result of the reset is due
  // from the rounds fired so far.
  localparam int unsigned RecordDelay = ENGINE_DEPTH + DRIVE_DEPTH + 2;
  localparam int unsigned DueToResult = ENGINE_REQ_DEPTH + WINDOW_LEAD + RESULT_LATENCY - 1;

  logic all_arrived;

  always_comb begin
    all_arrived = 1'b1;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (running_i[q] && !engine_arrive[q]) begin
        all_arrived = 1'b0;
      end
    end
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_bound
    logic [31:0] round_length;
    logic [31:0] herald_length;
    logic [31:0] result_age;
    logic [31:0] lead;

    assign round_length = 32'(member_round[q]);
    assign lead = shelved[q] ? SHELVE_LEAD_MIN + 32'(shelve_long_i[q]) : 32'd0;
    assign herald_length = MIN_WINDOW + 32'(herald_long_i[q]);
    assign result_age = 32'(round[q]) * round_length + RESULT_LATENCY - 1;

    always_comb begin
      if (rst_ni && PROPERTY == 1 && running_i[q] && !released_q) begin
        if (g_member[q].u_member.reset_on_q) begin
          assert (g_member[q].u_member.first_pending_q || first_ended[q]
                  || g_member[q].u_member.u_engine.win_req_o
                  || g_member[q].u_member.u_engine.lead_pending_q);
        end
        if (g_member[q].u_member.u_engine.finish_timer_q != '0 || engine_arrive[q]) begin
          assert (first_ended[q]);
        end
        if (g_member[q].u_member.first_pending_q) begin
          assert (g_member[q].u_member.u_engine.u_inflight.count_q == 1
                  && 32'(g_member[q].u_member.offset[0])
                     == 32'(g_member[q].u_member.to_end_q) + RESULT_LATENCY - 1);
        end
        if (first_ended[q] && !engine_arrive[q]) begin
          if (g_member[q].u_member.reset_on_q) begin
            if (g_member[q].u_member.u_engine.u_inflight.count_q != '0) begin
              assert (32'(age[q]) + 32'(g_member[q].u_member.offset[0]) == result_age);
            end else if (g_member[q].u_member.u_engine.herald_point_q) begin
              assert (32'(age[q]) + lead + herald_length + DueToResult == result_age);
            end else if (g_member[q].u_member.u_engine.lead_pending_q) begin
              // a shelved herald window waits out the lead after the point
              assert (g_member[q].u_member.u_engine.lead_herald_q
                      && 32'(age[q]) + (g_member[q].u_member.u_engine.lead_issue_q ? 0
                         : 32'(g_member[q].u_member.u_engine.lead_wait_q) + 1)
                         + herald_length + DueToResult == result_age);
            end else begin
              assert (g_member[q].u_member.u_engine.herald_pending_q
                      && 32'(age[q]) + 32'(g_member[q].u_member.u_engine.herald_wait_q) + 1 + lead
                         + herald_length + DueToResult == result_age);
            end
          end else begin
            // without heralds the reset's own result decides, and it may have fired
            assert (32'(g_member[q].u_member.u_engine.finish_timer_q) == RecordDelay - 1
                    && 32'(age[q]) == (herald_enable_i[q] ? result_age : RESULT_LATENCY - 1) + 1);
          end
        end
      end
    end
  end

  // Once every member has arrived, the barrier opens and releases within two cycles
  always_comb begin
    if (rst_ni && PROPERTY == 1) begin
      assert (!u_group_ctrl.halted_q[0] && !u_group_ctrl.restart_pending_q[0]);
    end
    if (rst_ni && PROPERTY == 1 && any_running && all_arrived && !released_q) begin
      assert (32'(min_age) <= (32'(max_limit) + 1) * 32'(max_round) + RESULT_LATENCY + 1
                               + 32'(u_group_ctrl.open_q[0]) + 2 * 32'(u_group_ctrl.settle_q[0]));
    end
  end

  // Helper invariant for induction: an open barrier has seen every member done
  always_comb begin
    if (rst_ni && u_group_ctrl.open_q[0]) begin
      for (int m = 0; m < NUM_QUBITS; m++) begin
        assert (decided[m] || !running_i[m] || halted[m]);
      end
    end
  end
`endif

  // Reach: the first release after a herald round, releases after a member ran out of rounds, and
  // one after a shelved member with the longer lead ran out of them
  always_comb begin
    if (rst_ni) begin
      c_release_second_round : cover (release_member != '0 && round[0] == 6'd2);
      c_release_exhausted_0 : cover (release_member != '0 && exhausted[0] && limit[0] == 3'd0);
      c_release_exhausted_1 : cover (release_member != '0 && exhausted[0] && limit[0] == 3'd1);
      c_release_shelved : cover (release_member != '0 && exhausted[0] && limit[0] == 3'd1
                                 && shelved[0] && shelve_long_i[0]);
    end
  end

endmodule
