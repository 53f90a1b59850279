// Registers of one qubit: configuration shadows and the active copy, counters and sticky errors.
//
// Software writes the shadow set and then sets APPLY. We copy the whole set to the active copy at
// the qubit's next shot start, or in the first cycle the qubit is idle, then clear APPLY and latch
// the shot number. While APPLY is pending the shadows refuse writes, so the copy is exactly the
// set software had when it asked for it. Every copy also reloads the qubit's tracking in the
// cycle after it, when the new active set first shows.

`include "aq_assert.svh"

module aq_regs_qubit
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned INDEX = 0,
    parameter int unsigned NUM_GROUPS = 16
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // register bus
    input  logic           wr_decode_i,
    input  reg_access_t    wr_decode_access_i,
    input  logic           wr_valid_i,
    input  reg_data_t      wr_data_i,
    input  reg_data_t      wr_data_plus_one_i,
    output logic           wr_refuse_o,
    input  logic           rd_sample_i,
    input  reg_access_t    rd_sample_access_i,
    output reg_data_t      rd_word_o,
    // active configuration and apply
    output qubit_cfg_t     cfg_o,
    output logic           reload_o,
    input  logic           idle_i,
    input  logic           shot_start_i,
    input  shot_t          shot_i,
    // events and lane status
    input  counter_event_t counter_event_i,
    input  cause_t         cause_event_i,
    input  logic           drop_i,
    input  logic           track_alarm_i,
    input  track_status_t  track_status_i,
    input  logic           lane_running_i,
    input  logic           lane_halted_i,
    input  pc_t            lane_pc_i,
    output logic           error_any_o
);

  localparam qubit_id_t Index = qubit_id_t'(INDEX);
  localparam int unsigned MapBits = $bits(qstate_e);
  localparam int unsigned MapEntries = 2 ** MapBits;
  localparam int unsigned NumCounters = $bits(counter_event_t);
  localparam reg_offset_t CounterOffset[NumCounters] = '{
      COUNTER_ATTEMPTS,
      COUNTER_HERALD_FAIL,
      COUNTER_LEAKAGE,
      COUNTER_DISCARD,
      COUNTER_LRU
  };

  localparam qubit_cfg_t ResetCfg = '{
      nco_freq: '0,
      nco_phase: '0,
      integ_shift: '0,
      disc_a: '0,
      disc_b: '0,
      disc_c: '0,
      disc_shift: '0,
      pi_pulse: '0,
      identity_pulse: '0,
      lru_pulse: '0,
      depletion_pulse: '0,
      depletion_delay: '0,
      shelve_pulse: SHELVE_RESET[PULSE_ID_WIDTH-1:0],
      shelved_pi_pulse: SHELVE_RESET[SHELVE_PI_LSB+:PULSE_ID_WIDTH],
      shelve_lead: SHELVE_RESET[SHELVE_LEAD_LSB+:SHELVE_LEAD_WIDTH],
      shelve_map: '{STATE_AMBIGUOUS, STATE_EXCITED, STATE_EXCITED, STATE_GROUND},
      ff_pulse: '0,
      pulse_slot: '0,
      settle: '0,
      herald_length: '0,
      retry_limit: '0,
      herald_enable: 1'b0,
      group: group_id_t'(INDEX),
      track_enable: 1'b0,
      track_shift: '0,
      track_length: '0,
      track_limit_i: '0,
      track_limit_q: '0,
      track_margin: '0,
      track_ref: '0
  };

  // Write decode, registered in the decode cycle so that the execute cycle only gates it. The
  // global clear commands are decoded here as well, one select per counter, to keep the clear off
  // a single net that would reach every counter bit of the block. Any shadow write is decoded into
  // a bit of its own as well, so the refusal and the shadow enables need no OR over the selects.
  localparam int unsigned ShadowWords = int'(QCFG_SHELVE) / 4 + 1;

  function automatic int unsigned word(reg_offset_t offset);
    return int'(offset) / 4;
  endfunction

  function automatic logic is_shadow(reg_offset_t offset);
    if (offset == QCFG_SHELVE) begin
      return 1'b1;
    end
    return (offset <= QCFG_GROUP) || (offset >= QCFG_FF_PULSE && offset <= QCFG_DEPLETION);
  endfunction

  logic cfg_hit;
  logic counter_hit;
  logic status_hit;
  logic command_hit;
  logic [ShadowWords-1:0] shadow_select_q;
  logic shadow_hit_q;
  logic apply_select_q;
  logic [NumCounters-1:0] counter_select_q;
  logic error_select_q;
  logic [NumCounters-1:0] counter_clear_select_q;
  logic error_clear_select_q;

  assign cfg_hit = (wr_decode_access_i.region == REGION_QCFG) &&
                   (wr_decode_access_i.index == Index);
  assign counter_hit = (wr_decode_access_i.region == REGION_COUNTER) &&
                       (wr_decode_access_i.index == Index);
  assign status_hit = (wr_decode_access_i.region == REGION_QSTATUS) &&
                      (wr_decode_access_i.index == Index);
  assign command_hit = (wr_decode_access_i.region == REGION_GLOBAL) &&
                       (wr_decode_access_i.offset == REG_CMD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_select_q  <= '0;
      shadow_hit_q     <= 1'b0;
      apply_select_q   <= 1'b0;
      counter_select_q <= '0;
      error_select_q   <= 1'b0;
    end else if (wr_decode_i) begin
      for (int unsigned n = 0; n < ShadowWords; n++) begin
        shadow_select_q[n] <= cfg_hit && is_shadow(reg_offset_t'(4 * n)) &&
            (wr_decode_access_i.offset == reg_offset_t'(4 * n));
      end
      shadow_hit_q   <= cfg_hit && is_shadow(wr_decode_access_i.offset);
      apply_select_q <= cfg_hit && (wr_decode_access_i.offset == QCFG_APPLY);
      for (int unsigned c = 0; c < NumCounters; c++) begin
        counter_select_q[c] <= counter_hit && (wr_decode_access_i.offset == CounterOffset[c]);
      end
      error_select_q <= status_hit && (wr_decode_access_i.offset == QSTATUS_ERROR);
      counter_clear_select_q <= {NumCounters{command_hit}};
      error_clear_select_q <= command_hit;
    end
  end

  logic write_shadow;
  logic write_apply;
  logic refuse_group;
  logic refuse_lead;
  logic apply_pending_q;

  assign write_shadow = wr_valid_i && shadow_hit_q;
  assign write_apply = wr_valid_i && apply_select_q && wr_data_i[0];
  assign refuse_group = shadow_select_q[word(
      QCFG_GROUP
  )] && (32'(wr_data_i[GROUP_ID_WIDTH-1:0]) >= NUM_GROUPS);

  assign refuse_lead = shadow_select_q[word(QCFG_SHELVE)]
      && (32'(wr_data_i[SHELVE_LEAD_LSB+:SHELVE_LEAD_WIDTH]) < SHELVE_LEAD_MIN);

  assign wr_refuse_o = write_shadow && (apply_pending_q || refuse_group || refuse_lead);

  // Shadow set
  qubit_cfg_t shadow_q;
  logic shadow_we;

  assign shadow_we = write_shadow && !wr_refuse_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= ResetCfg;
    end else if (shadow_we) begin
      if (shadow_select_q[word(QCFG_NCO_FREQ)]) begin
        shadow_q.nco_freq <= wr_data_i;
      end
      if (shadow_select_q[word(QCFG_NCO_PHASE)]) begin
        shadow_q.nco_phase <= wr_data_i;
      end
      if (shadow_select_q[word(QCFG_SHIFT)]) begin
        shadow_q.integ_shift <= wr_data_i[INTEG_SHIFT_WIDTH-1:0];
        shadow_q.disc_shift  <= wr_data_i[SHIFT_DISC_LSB+:THRESHOLD_SHIFT_WIDTH];
      end
      if (shadow_select_q[word(QCFG_PULSE)]) begin
        shadow_q.pi_pulse <= wr_data_i[PULSE_ID_WIDTH-1:0];
        shadow_q.identity_pulse <= wr_data_i[PULSE_IDENTITY_LSB+:PULSE_ID_WIDTH];
        shadow_q.lru_pulse <= wr_data_i[PULSE_LRU_LSB+:PULSE_ID_WIDTH];
        shadow_q.depletion_pulse <= wr_data_i[PULSE_DEPLETION_LSB+:PULSE_ID_WIDTH];
      end
      if (shadow_select_q[word(QCFG_BOUNDARY0_AB)]) begin
        shadow_q.disc_a[0] <= wr_data_i[COEF_WIDTH-1:0];
        shadow_q.disc_b[0] <= wr_data_i[BOUNDARY_B_LSB+:COEF_WIDTH];
      end
      if (shadow_select_q[word(QCFG_BOUNDARY0_C)]) begin
        shadow_q.disc_c[0] <= wr_data_i[COEF_WIDTH-1:0];
      end
      if (shadow_select_q[word(QCFG_BOUNDARY1_AB)]) begin
        shadow_q.disc_a[1] <= wr_data_i[COEF_WIDTH-1:0];
        shadow_q.disc_b[1] <= wr_data_i[BOUNDARY_B_LSB+:COEF_WIDTH];
      end
      if (shadow_select_q[word(QCFG_BOUNDARY1_C)]) begin
        shadow_q.disc_c[1] <= wr_data_i[COEF_WIDTH-1:0];
      end
      if (shadow_select_q[word(QCFG_BOUNDARY2_AB)]) begin
        shadow_q.disc_a[2] <= wr_data_i[COEF_WIDTH-1:0];
        shadow_q.disc_b[2] <= wr_data_i[BOUNDARY_B_LSB+:COEF_WIDTH];
      end
      if (shadow_select_q[word(QCFG_BOUNDARY2_C)]) begin
        shadow_q.disc_c[2] <= wr_data_i[COEF_WIDTH-1:0];
      end
      if (shadow_select_q[word(QCFG_TIMING)]) begin
        shadow_q.pulse_slot <= wr_data_i[SLOT_WIDTH-1:0];
        shadow_q.settle <= wr_data_i[TIMING_SETTLE_LSB+:SLOT_WIDTH];
      end
      if (shadow_select_q[word(QCFG_HERALD)]) begin
        shadow_q.herald_length <= wr_data_i[WINDOW_LEN_WIDTH-1:0];
        shadow_q.herald_enable <= wr_data_i[HERALD_ENABLE_BIT];
      end
      if (shadow_select_q[word(QCFG_RETRY)]) begin
        shadow_q.retry_limit <= wr_data_i[RETRY_WIDTH-1:0];
      end
      if (shadow_select_q[word(QCFG_GROUP)]) begin
        shadow_q.group <= wr_data_i[GROUP_ID_WIDTH-1:0];
      end
      if (shadow_select_q[word(QCFG_FF_PULSE)]) begin
        shadow_q.ff_pulse <= wr_data_i[FF_PULSES*PULSE_ID_WIDTH-1:0];
      end
      if (shadow_select_q[word(QCFG_TRACK_CTRL)]) begin
        shadow_q.track_enable <= wr_data_i[TRACK_ENABLE_BIT];
        shadow_q.track_shift  <= wr_data_i[TRACK_SHIFT_LSB+:TRACK_SHIFT_WIDTH];
        shadow_q.track_length <= wr_data_i[TRACK_LENGTH_LSB+:WINDOW_LEN_WIDTH];
      end
      if (shadow_select_q[word(QCFG_TRACK_LIMIT_I)]) begin
        shadow_q.track_limit_i <= wr_data_i;
      end
      if (shadow_select_q[word(QCFG_TRACK_LIMIT_Q)]) begin
        shadow_q.track_limit_q <= wr_data_i;
      end
      if (shadow_select_q[word(QCFG_TRACK_MARGIN01)]) begin
        shadow_q.track_margin[0] <= wr_data_i[COEF_WIDTH-1:0];
        shadow_q.track_margin[1] <= wr_data_i[MARGIN_ODD_LSB+:COEF_WIDTH];
      end
      if (shadow_select_q[word(QCFG_TRACK_MARGIN2)]) begin
        shadow_q.track_margin[2] <= wr_data_i[COEF_WIDTH-1:0];
      end
      for (int unsigned j = 0; j < NUM_CENTROIDS; j++) begin
        if (shadow_select_q[word(QCFG_REF_GROUND_I)+2*j]) begin
          shadow_q.track_ref[j].i <= wr_data_i;
        end
        if (shadow_select_q[word(QCFG_REF_GROUND_Q)+2*j]) begin
          shadow_q.track_ref[j].q <= wr_data_i;
        end
      end
      if (shadow_select_q[word(QCFG_DEPLETION)]) begin
        shadow_q.depletion_delay <= wr_data_i[DEPLETION_DELAY_WIDTH-1:0];
      end
      if (shadow_select_q[word(QCFG_SHELVE)]) begin
        shadow_q.shelve_pulse <= wr_data_i[PULSE_ID_WIDTH-1:0];
        shadow_q.shelved_pi_pulse <= wr_data_i[SHELVE_PI_LSB+:PULSE_ID_WIDTH];
        shadow_q.shelve_lead <= wr_data_i[SHELVE_LEAD_LSB+:SHELVE_LEAD_WIDTH];
        for (int unsigned j = 0; j < MapEntries; j++) begin
          shadow_q.shelve_map[j] <= qstate_e'(wr_data_i[SHELVE_MAP_LSB+MapBits*j+:MapBits]);
        end
      end
    end
  end

  // Apply at shot start, or at once while idle. Both inputs arrive registered, so an APPLY that
  // executes in the cycle after a shot start still takes that shot.
  qubit_cfg_t active_q;
  shot_t applied_shot_q;
  logic apply_request;
  logic apply_now;

  assign apply_request = apply_pending_q || write_apply;
  assign apply_now = apply_request && (shot_start_i || idle_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_pending_q <= 1'b0;
      active_q <= ResetCfg;
      applied_shot_q <= '0;
    end else begin
      apply_pending_q <= apply_request && !apply_now;
      if (apply_now) begin
        active_q <= shadow_q;
        applied_shot_q <= shot_i;
      end
    end
  end

  assign cfg_o = active_q;

  // Tracking reload, in the first cycle of the new active set
  logic reload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q <= 1'b0;
    end else begin
      reload_q <= apply_now;
    end
  end

  assign reload_o = reload_q;

  // Counters
  reg_data_t [NumCounters-1:0] count_q;

  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    reg_data_t count_plus_one;
    logic load;
    logic clear;

    assign count_plus_one = saturating_increment(count_q[c]);
    assign load = wr_valid_i && counter_select_q[c];
    assign clear = wr_valid_i && counter_clear_select_q[c] && wr_data_i[CMD_COUNTER_CLEAR];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[c] <= '0;
      end else begin
        count_q[c] <= counter_next(
            count_q[c],
            count_plus_one,
            counter_event_i[c],
            clear,
            load,
            wr_data_i,
            wr_data_plus_one_i
        );
      end
    end

`ifdef AQ_ASSERTIONS_ON
    // The checks compare registered copies of the terms. Written as |=> on the combinational
    // load and clear, they failed in Verilator on plain counter loads whose results were right.
    reg_data_t count_before_q;
    logic counted_q;
    logic rested_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_before_q <= '0;
        counted_q <= 1'b0;
        rested_q <= 1'b0;
      end else begin
        count_before_q <= count_q[c];
        counted_q <= counter_event_i[c] && !load && !clear && !(&count_q[c]);
        rested_q <= !counter_event_i[c] && !load && !clear;
      end
    end

    `AQ_ASSERT(a_event_counted, counted_q |-> count_q[c] == count_before_q + 1'b1, clk_i, rst_ni)
    `AQ_ASSERT(a_quiet_holds, rested_q |-> count_q[c] == count_before_q, clk_i, rst_ni)
`endif
  end

  // Sticky errors
  logic [ERROR_WIDTH-1:0] error_q;
  logic [ERROR_WIDTH-1:0] error_set;
  logic [ERROR_WIDTH-1:0] error_clear;

  assign error_set = {track_alarm_i, drop_i, cause_event_i};

  always_comb begin
    error_clear = '0;
    if (wr_valid_i && error_clear_select_q && wr_data_i[CMD_ERROR_CLEAR]) begin
      error_clear = '1;
    end else if (wr_valid_i && error_select_q) begin
      error_clear = wr_data_i[ERROR_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else begin
      error_q <= (error_q & ~error_clear) | error_set;
    end
  end

  assign error_any_o = |error_q;

  // Read sample
  reg_data_t cfg_value;
  reg_data_t read_value;
  reg_data_t rd_word_q;

  always_comb begin
    cfg_value = '0;
    unique case (rd_sample_access_i.offset)
      QCFG_NCO_FREQ: cfg_value = shadow_q.nco_freq;
      QCFG_NCO_PHASE: cfg_value = shadow_q.nco_phase;
      QCFG_SHIFT: begin
        cfg_value[INTEG_SHIFT_WIDTH-1:0] = shadow_q.integ_shift;
        cfg_value[SHIFT_DISC_LSB+:THRESHOLD_SHIFT_WIDTH] = shadow_q.disc_shift;
      end
      QCFG_PULSE: begin
        cfg_value[PULSE_ID_WIDTH-1:0] = shadow_q.pi_pulse;
        cfg_value[PULSE_IDENTITY_LSB+:PULSE_ID_WIDTH] = shadow_q.identity_pulse;
        cfg_value[PULSE_LRU_LSB+:PULSE_ID_WIDTH] = shadow_q.lru_pulse;
        cfg_value[PULSE_DEPLETION_LSB+:PULSE_ID_WIDTH] = shadow_q.depletion_pulse;
      end
      QCFG_BOUNDARY0_AB: cfg_value = {shadow_q.disc_b[0], shadow_q.disc_a[0]};
      QCFG_BOUNDARY0_C: cfg_value[COEF_WIDTH-1:0] = shadow_q.disc_c[0];
      QCFG_BOUNDARY1_AB: cfg_value = {shadow_q.disc_b[1], shadow_q.disc_a[1]};
      QCFG_BOUNDARY1_C: cfg_value[COEF_WIDTH-1:0] = shadow_q.disc_c[1];
      QCFG_BOUNDARY2_AB: cfg_value = {shadow_q.disc_b[2], shadow_q.disc_a[2]};
      QCFG_BOUNDARY2_C: cfg_value[COEF_WIDTH-1:0] = shadow_q.disc_c[2];
      QCFG_TIMING: cfg_value = {shadow_q.settle, shadow_q.pulse_slot};
      QCFG_HERALD: begin
        cfg_value[WINDOW_LEN_WIDTH-1:0] = shadow_q.herald_length;
        cfg_value[HERALD_ENABLE_BIT] = shadow_q.herald_enable;
      end
      QCFG_RETRY: cfg_value[RETRY_WIDTH-1:0] = shadow_q.retry_limit;
      QCFG_GROUP: cfg_value[GROUP_ID_WIDTH-1:0] = shadow_q.group;
      QCFG_APPLY: cfg_value[0] = apply_pending_q;
      QCFG_APPLIED_SHOT: cfg_value = applied_shot_q;
      QCFG_FF_PULSE: cfg_value[FF_PULSES*PULSE_ID_WIDTH-1:0] = shadow_q.ff_pulse;
      QCFG_TRACK_CTRL: begin
        cfg_value[TRACK_ENABLE_BIT] = shadow_q.track_enable;
        cfg_value[TRACK_SHIFT_LSB+:TRACK_SHIFT_WIDTH] = shadow_q.track_shift;
        cfg_value[TRACK_LENGTH_LSB+:WINDOW_LEN_WIDTH] = shadow_q.track_length;
      end
      QCFG_TRACK_LIMIT_I: cfg_value = shadow_q.track_limit_i;
      QCFG_TRACK_LIMIT_Q: cfg_value = shadow_q.track_limit_q;
      QCFG_TRACK_MARGIN01: cfg_value = {shadow_q.track_margin[1], shadow_q.track_margin[0]};
      QCFG_TRACK_MARGIN2: cfg_value[COEF_WIDTH-1:0] = shadow_q.track_margin[2];
      QCFG_REF_GROUND_I: cfg_value = shadow_q.track_ref[STATE_GROUND].i;
      QCFG_REF_GROUND_Q: cfg_value = shadow_q.track_ref[STATE_GROUND].q;
      QCFG_REF_EXCITED_I: cfg_value = shadow_q.track_ref[STATE_EXCITED].i;
      QCFG_REF_EXCITED_Q: cfg_value = shadow_q.track_ref[STATE_EXCITED].q;
      QCFG_REF_LEAKAGE_I: cfg_value = shadow_q.track_ref[STATE_LEAKAGE].i;
      QCFG_REF_LEAKAGE_Q: cfg_value = shadow_q.track_ref[STATE_LEAKAGE].q;
      QCFG_DEPLETION: cfg_value[DEPLETION_DELAY_WIDTH-1:0] = shadow_q.depletion_delay;
      QCFG_SHELVE: begin
        cfg_value[PULSE_ID_WIDTH-1:0] = shadow_q.shelve_pulse;
        cfg_value[SHELVE_PI_LSB+:PULSE_ID_WIDTH] = shadow_q.shelved_pi_pulse;
        cfg_value[SHELVE_LEAD_LSB+:SHELVE_LEAD_WIDTH] = shadow_q.shelve_lead;
        cfg_value[SHELVE_MAP_LSB+:MapEntries*MapBits] = shadow_q.shelve_map;
      end
      default: cfg_value = '0;
    endcase
  end

  always_comb begin
    read_value = '0;
    unique case (rd_sample_access_i.region)
      REGION_QCFG: read_value = cfg_value;
      REGION_COUNTER: begin
        for (int unsigned c = 0; c < NumCounters; c++) begin
          if (rd_sample_access_i.offset == CounterOffset[c]) begin
            read_value = count_q[c];
          end
        end
      end
      REGION_QSTATUS: begin
        if (rd_sample_access_i.offset == QSTATUS_LANE) begin
          read_value[LANE_RUNNING_BIT] = lane_running_i;
          read_value[LANE_HALTED_BIT] = lane_halted_i;
          read_value[LANE_IDLE_BIT] = idle_i;
          read_value[STATUS_PC_LSB+:PC_WIDTH] = lane_pc_i;
        end else if (rd_sample_access_i.offset == QSTATUS_TRACK) begin
          read_value = track_status_word(track_status_i);
        end else begin
          read_value = reg_data_t'(error_q);
        end
      end
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rd_sample_i && (rd_sample_access_i.index == Index)) begin
      rd_word_q <= read_value;
    end
  end

  assign rd_word_o = rd_word_q;

  // Invariants
  `AQ_STATIC_ASSERT(s_counters, NumCounters == 5)
  `AQ_STATIC_ASSERT(s_counter_block,
                    int'(COUNTER_LRU) < COUNTER_STRIDE && MAX_QUBITS * COUNTER_STRIDE <= 'h1000)
  `AQ_STATIC_ASSERT(s_own_group, INDEX < NUM_GROUPS)
  `AQ_STATIC_ASSERT(s_ff_pulses_fit, FF_PULSES * PULSE_ID_WIDTH <= REG_DATA_WIDTH)
  `AQ_STATIC_ASSERT(s_track_ctrl_fits, TRACK_LENGTH_LSB + WINDOW_LEN_WIDTH <= REG_DATA_WIDTH)
  `AQ_STATIC_ASSERT(s_pulse_fits, PULSE_DEPLETION_LSB + PULSE_ID_WIDTH <= REG_DATA_WIDTH)
  `AQ_STATIC_ASSERT(s_depletion_last, QCFG_DEPLETION > QCFG_REF_LEAKAGE_Q
                    && int'(QCFG_DEPLETION) < QCFG_STRIDE)
  `AQ_STATIC_ASSERT(s_shelve_last, QCFG_SHELVE == QCFG_DEPLETION + 4
                    && int'(QCFG_SHELVE) < QCFG_STRIDE)
  `AQ_STATIC_ASSERT(s_shelve_fits, SHELVE_MAP_LSB + MapEntries * MapBits == REG_DATA_WIDTH
                    && SHELVE_LEAD_LSB + SHELVE_LEAD_WIDTH <= SHELVE_MAP_LSB)
  `AQ_STATIC_ASSERT(s_shelve_reset_map,
                    ResetCfg.shelve_map == SHELVE_RESET[SHELVE_MAP_LSB+:MapEntries*MapBits])
  `AQ_STATIC_ASSERT(s_shelve_reset_legal,
                    32'(SHELVE_RESET[SHELVE_LEAD_LSB+:SHELVE_LEAD_WIDTH]) >= SHELVE_LEAD_MIN)
  `AQ_STATIC_ASSERT(s_ref_order,
                    int'(QCFG_REF_LEAKAGE_Q) == int'(QCFG_REF_GROUND_I) + 8 * NUM_CENTROIDS - 4)
  `AQ_ASSERT(a_shadow_hit, shadow_hit_q == (|shadow_select_q), clk_i, rst_ni)
  `AQ_ASSERT(a_active_only_on_apply, !apply_now |=> $stable(active_q), clk_i, rst_ni)
  `AQ_ASSERT(a_apply_clears, apply_now |=> !apply_pending_q, clk_i, rst_ni)
  `AQ_ASSERT(a_reload_with_copy, reload_o == $past(apply_now), clk_i, rst_ni)
  `AQ_ASSERT(a_shadow_frozen, apply_pending_q |=> $stable(shadow_q), clk_i, rst_ni)
  `AQ_ASSERT(a_idle_no_pending, idle_i |=> !apply_pending_q, clk_i, rst_ni)
  `AQ_ASSERT(a_group_legal, 32'(active_q.group) < NUM_GROUPS, clk_i, rst_ni)
  `AQ_ASSERT(a_lead_legal, 32'(active_q.shelve_lead) >= SHELVE_LEAD_MIN, clk_i, rst_ni)
  `AQ_ASSERT(a_error_set_wins, |error_set |=> (error_q & $past(error_set)) == $past(error_set),
             clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_cfg_known, cfg_o, clk_i, rst_ni)
  `AQ_COVER(c_apply_at_shot, apply_pending_q && shot_start_i, clk_i, rst_ni)
  `AQ_COVER(c_apply_while_idle, write_apply && idle_i, clk_i, rst_ni)
  `AQ_COVER(c_track_alarm_cleared, track_alarm_i && error_clear[ERROR_TRACK_BIT], clk_i, rst_ni)

endmodule
