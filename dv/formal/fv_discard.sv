// Discard bit and causes of every record kind, one reset engine with free measures and shots

module fv_discard
  import aq_pkg::*;
(
    input logic    clk_i,
    input logic    meas_valid_i,
    input logic    meas_long_i,
    input logic    meas_reset_i,
    input logic    meas_lru_i,
    input logic    meas_shelve_i,
    input logic    shot_start_i,
    input logic    shot_end_i,
    input cause_t  lane_cause_i,
    input qstate_e result_state_i,
    input logic    result_adc_i,
    input logic    result_lost_i,
    input logic    drive_fault_i,
    input logic    drive_ready_i,
    input logic    pulse_slot_i,
    input logic    settle_i,
    input logic    herald_long_i,
    input logic    retry_limit_i,
    input logic    herald_enable_i,
    input logic    shelve_long_i,
    input logic    halt_i,
    input logic    restart_i,
    input logic    release_i
);

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  logic [11:0] now_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 12'd1;
    end
  end

  logic               arrive;
  logic               lane_arrive;
  logic               record_valid;
  record_desc_t       record;
  logic               trig_valid;
  cause_t             cause_event;
  logic               busy;
  logic               first_ended;
  logic         [7:0] age;
  logic               decided;
  logic               gave_up;
  logic               exhausted;
  logic         [5:0] round;
  logic         [2:0] limit;
  cause_t             causes;
  logic               halted;

  fv_member #(
      .QUBIT(0),
      .SINGLE_RESET(1'b0)
  ) u_member (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .now_i          (time_t'(now_q)),
      .running_i      (1'b1),
      .meas_valid_i   (meas_valid_i),
      .meas_long_i    (meas_long_i),
      .meas_reset_i   (meas_reset_i),
      .meas_lru_i     (meas_lru_i),
      .meas_shelve_i  (meas_shelve_i),
      .shot_start_i   (shot_start_i),
      .shot_end_i     (shot_end_i),
      .lane_cause_i   (lane_cause_i),
      .result_state_i (result_state_i),
      .result_adc_i   (result_adc_i),
      .result_lost_i  (result_lost_i),
      .drive_fault_i  (drive_fault_i),
      .drive_ready_i  (drive_ready_i),
      .pulse_slot_i   (pulse_slot_i),
      .settle_i       (settle_i),
      .herald_long_i  (herald_long_i),
      .retry_limit_i  (retry_limit_i),
      .herald_enable_i(herald_enable_i),
      .shelve_long_i  (shelve_long_i),
      .release_i      (release_i),
      .halt_i         (halt_i),
      .restart_i      (restart_i),
      .arrive_o       (arrive),
      .lane_arrive_o  (lane_arrive),
      .record_valid_o (record_valid),
      .record_o       (record),
      .trig_valid_o   (trig_valid),
      .cause_event_o  (cause_event),
      .busy_o         (busy),
      .first_ended_o  (first_ended),
      .age_o          (age),
      .decided_o      (decided),
      .gave_up_o      (gave_up),
      .exhausted_o    (exhausted),
      .round_o        (round),
      .limit_o        (limit),
      .shelved_o      (),
      .causes_o       (causes),
      .halted_o       (halted)
  );

  // Group side: a release only for an arrived engine, a restart only of a halted one. The lane stub
  // waits at the reset's barrier, so no measure is presented while a reset runs.
  logic reset_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || halt_i || restart_i) begin
      reset_open_q <= 1'b0;
    end else if (u_member.accept && meas_reset_i) begin
      reset_open_q <= 1'b1;
    end else if (release_i) begin
      reset_open_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!release_i || arrive);
      assume (!restart_i || halted);
      assume (!halt_i || !halted);
      assume (!meas_valid_i || !reset_open_q);
      // shortest windows and slots, so a reset runs out of rounds within the proof's depth
      assume (!meas_long_i && !herald_long_i && !pulse_slot_i && !settle_i);
    end else begin
      assume (!halt_i && !restart_i && !release_i);
    end
  end

  // Properties: the record's causes are those the shot has accumulated, and discard follows them
  always_comb begin
    if (rst_ni && record_valid) begin
      case (record.kind)
        REC_MEASURE: begin
          a_measure_causes : assert (record.causes == causes);
          a_measure_discard : assert (record.discard == (causes != '0));
        end
        REC_RESET: begin
          a_reset_causes : assert (record.causes == causes);
          a_reset_discard : assert (record.discard == (gave_up || causes != '0));
          a_reset_exhausted : assert (!exhausted || record.causes.exhausted);
        end
        default: begin
          a_other_discard : assert (record.discard);
        end
      endcase
    end
  end

  // Reach: a measure record after an exhausted reset in the same shot, the record of a plain LRU
  // measure that read leakage, and a reset that played the lru pulse and succeeded
  logic exhausted_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || shot_start_i || halt_i) begin
      exhausted_seen_q <= 1'b0;
    end else if (record_valid && record.kind == REC_RESET && record.causes.exhausted) begin
      exhausted_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_measure_after_exhausted :
      cover (exhausted_seen_q && record_valid && record.kind == REC_MEASURE);
      c_exhausted_0 :
      cover (record_valid && record.kind == REC_RESET && record.causes.exhausted && limit == 3'd0);
      c_exhausted_1 :
      cover (record_valid && record.kind == REC_RESET && record.causes.exhausted && limit == 3'd1);
      c_lru_measure :
      cover (record_valid && record.kind == REC_MEASURE && record.lru_count == 4'd1
             && record.causes.state);
      c_lru_reset :
      cover (record_valid && record.kind == REC_RESET && record.lru_count != '0 && !gave_up
             && record.discard);
      c_shelved_exhausted :
      cover (record_valid && record.kind == REC_RESET && record.shelved && record.causes.exhausted
             && limit == 3'd1);
    end
  end

endmodule
