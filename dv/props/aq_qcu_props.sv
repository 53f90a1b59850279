// Concurrent checks of the key properties, bound into aq_qcu for the top-level tests

`include "aq_assert.svh"

module aq_qcu_props
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input logic                                            clk_i,
    input logic                                            rst_n,
    input qubit_cfg_t      [NUM_QUBITS-1:0]                qubit_cfg,
    input window_tag_t     [NUM_QUBITS-1:0]                adc_tag,
    input logic            [NUM_QUBITS-1:0]                trig_valid,
    input drive_req_t      [NUM_QUBITS-1:0]                trig,
    input logic            [NUM_QUBITS-1:0]                trig_cancel,
    input logic            [NUM_QUBITS-1:0]                own_valid,
    input result_t         [NUM_QUBITS-1:0]                own_result,
    input logic            [NUM_QUBITS-1:0]                drive_valid_o,
    input logic            [NUM_QUBITS-1:0]                member_halt,
    input logic            [NUM_QUBITS-1:0]                member_release,
    input logic            [NUM_QUBITS-1:0]                member_restart,
    // per group: restart commands and halted status
    input logic            [NUM_QUBITS-1:0]                restart_cmd,
    input logic            [NUM_QUBITS-1:0]                group_halted,
    input logic            [NUM_QUBITS-1:0]                halt_req,
    input logic            [NUM_QUBITS-1:0]                lane_arrive,
    input logic            [NUM_QUBITS-1:0]                engine_arrive,
    input logic            [NUM_QUBITS-1:0]                lane_running,
    input logic            [NUM_QUBITS-1:0]                capture_rsp_valid,
    input capture_rsp_t    [NUM_QUBITS-1:0]                capture_rsp,
    input cause_t          [NUM_QUBITS-1:0]                lane_cause,
    input logic            [NUM_QUBITS-1:0]                record_valid,
    input record_desc_t    [NUM_QUBITS-1:0]                record,
    input logic            [NUM_QUBITS-1:0]                meas_valid,
    input meas_req_t       [NUM_QUBITS-1:0]                meas,
    input logic            [NUM_QUBITS-1:0]                meas_ready,
    input logic            [NUM_QUBITS-1:0]                win_req,
    input window_req_t     [NUM_QUBITS-1:0]                win_req_data,
    input logic            [NUM_QUBITS-1:0]                win_deplete,
    input logic                                            m_axi_wvalid_o,
    input logic                                            m_axi_wready_i,
    input logic            [ SEQ_WIDTH-1:0]                wdata_sequence,
    input logic            [NUM_QUBITS-1:0]                stream_drop,
    input logic                                            stream_start,
    input logic                                            stream_full_mode,
    // lane triggers and feedforward
    input logic            [NUM_QUBITS-1:0]                play_valid,
    input drive_req_t      [NUM_QUBITS-1:0]                play,
    input logic            [NUM_QUBITS-1:0]                ff_valid,
    input ff_req_t         [NUM_QUBITS-1:0]                ff_lookup,
    input ff_table_cfg_t   [ FF_TABLES-1:0]                ff_cfg,
    input logic            [ FF_TABLES-1:0]                ff_open,
    input logic            [ FF_TABLES-1:0]                ff_host_req,
    input ff_entry_t       [ FF_TABLES-1:0]                ff_rdata,
    input logic            [NUM_QUBITS-1:0]                entry_valid,
    input feedback_entry_t [NUM_QUBITS-1:0]                entry,
    input logic            [NUM_QUBITS-1:0]                ff_trig_valid,
    input logic            [NUM_QUBITS-1:0]                ff_timeout,
    input logic            [NUM_QUBITS-1:0]                ff_adc,
    input pulse_id_t       [NUM_QUBITS-1:0]                identity_pulse,
    input pulse_id_t       [NUM_QUBITS-1:0][FF_PULSES-1:0] ff_pulse,
    input pulse_id_t       [NUM_QUBITS-1:0]                drive_pulse_o,
    input logic            [NUM_QUBITS-1:0]                drive_phase_reset_o,
    input logic            [NUM_QUBITS-1:0]                drive_ready_i,
    input logic            [NUM_QUBITS-1:0]                drive_fault,
    // depletion triggers
    input logic            [NUM_QUBITS-1:0]                readout_valid_o,
    input pulse_id_t       [NUM_QUBITS-1:0]                readout_pulse_o,
    input logic            [NUM_QUBITS-1:0]                readout_ready_i,
    input logic            [NUM_QUBITS-1:0]                readout_fault
);

`ifdef AQ_ASSERTIONS_ON

  // The window tag leaves the converter interface ADC_IF_DEPTH after the port cycle of its word
  localparam int unsigned TriggerAfterTag = FEEDBACK_LATENCY - DRIVE_DEPTH - ADC_IF_DEPTH;

  // Windows from their request to the trigger request that their result may raise, which comes
  // WINDOW_LEAD + length - 1 + FEEDBACK_LATENCY - DRIVE_DEPTH cycles after the request
  localparam int unsigned TriggerAfterIssue = WINDOW_LEAD - 1 + FEEDBACK_LATENCY - DRIVE_DEPTH;
  localparam int unsigned WindowListDepth = 16;
  localparam int unsigned WindowListWidth = $clog2(WindowListDepth);

  typedef struct packed {
    logic [31:0] due;
    meas_tag_t   tag;
    logic        plain;
    logic        lru;
  } window_t;

  logic [NUM_QUBITS-1:0] last_word;
  logic [NUM_QUBITS-1:0] arrived;

  // Histories are kept in registers rather than by $past of combinational terms, which Verilator
  // samples after the clock edge
  logic [TriggerAfterTag-1:0][NUM_QUBITS-1:0] last_word_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      last_word_q <= '0;
    end else begin
      last_word_q <= {last_word_q[TriggerAfterTag-2:0], last_word};
    end
  end

  // Cycle count for the due cycles of the trigger checks
  logic [31:0] cycle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
    end
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_qubit
    assign last_word[q] = adc_tag[q].in_window && adc_tag[q].last;
    assign arrived[q]   = lane_arrive[q] || engine_arrive[q] || !lane_running[q];
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_check

    // Property 5 for every window: the trigger request that its result decides comes in the cycle
    // due, with the pulse that the result and the measure's mode and LRU flag call for. A plain
    // measure with the LRU flag always triggers. Windows end in issue order, so they are kept in a
    // list by issue and checked at its head.
    logic       [WindowListWidth-1:0] list_read_q;
    logic       [WindowListWidth-1:0] list_write_q;
    logic       [  WindowListWidth:0] list_count_q;
    window_t    [WindowListDepth-1:0] list_q;
    window_t                          head;
    logic                             head_due;
    logic                             issue_reset_q;
    logic                             issue_lru_q;
    logic                             reset_lru_q;
    logic       [   ENGINE_DEPTH-1:0] result_valid_q;
    result_t    [   ENGINE_DEPTH-1:0] result_q;
    qubit_cfg_t                       cfg_q;
    window_t                          issued;
    logic                             result_arrived;
    logic                             leaked;
    logic                             plain_slot;
    logic                             reset_usable;
    pulse_id_t                        expected_pulse;

    assign head = list_q[list_read_q];
    assign head_due = list_count_q != '0 && head.due == cycle_q;

    always_comb begin
      issued.due   = cycle_q + 32'(TriggerAfterIssue) + 32'(win_req_data[q].length);
      issued.tag   = win_req_data[q].tag;
      issued.plain = !win_req_data[q].tag.herald && !issue_reset_q;
      issued.lru   = win_req_data[q].tag.herald ? reset_lru_q : issue_lru_q;
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        list_read_q <= '0;
        list_write_q <= '0;
        list_count_q <= '0;
        issue_reset_q <= 1'b0;
        issue_lru_q <= 1'b0;
        reset_lru_q <= 1'b0;
        result_valid_q <= '0;
      end else begin
        // a lane window is the first request after its acceptance, the next cycle or, when
        // shelved, the lead later, and no other measure is accepted in between
        if (meas_valid[q] && meas_ready[q]) begin
          issue_reset_q <= meas[q].mode == MEAS_RESET;
          issue_lru_q   <= meas[q].lru;
        end
        if (meas_valid[q] && meas_ready[q] && meas[q].mode == MEAS_RESET) begin
          reset_lru_q <= meas[q].lru;
        end
        result_valid_q <= {result_valid_q[ENGINE_DEPTH-2:0], own_valid[q]};
        // a flush abandons every window in flight
        if (member_halt[q]) begin
          list_read_q  <= '0;
          list_write_q <= '0;
          list_count_q <= '0;
        end else begin
          if (win_req[q]) begin
            list_write_q <= list_write_q + 1'b1;
          end
          if (head_due) begin
            list_read_q <= list_read_q + 1'b1;
          end
          list_count_q <= list_count_q + (WindowListWidth + 1)'(win_req[q])
              - (WindowListWidth + 1)'(head_due);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (win_req[q]) begin
        list_q[list_write_q] <= issued;
      end
      result_q <= {result_q[ENGINE_DEPTH-2:0], own_result[q]};
      cfg_q <= qubit_cfg[q];
    end

    // The result at the engine came ENGINE_DEPTH cycles before the trigger request
    assign result_arrived = result_valid_q[ENGINE_DEPTH-1]
        && result_q[ENGINE_DEPTH-1].tag == head.tag;
    assign leaked = result_arrived && result_q[ENGINE_DEPTH-1].state == STATE_LEAKAGE;
    assign plain_slot = head.plain && head.lru;
    assign reset_usable = !head.plain && result_arrived && !result_q[ENGINE_DEPTH-1].adc_fault
        && (result_q[ENGINE_DEPTH-1].state == STATE_GROUND
            || result_q[ENGINE_DEPTH-1].state == STATE_EXCITED || (leaked && head.lru));

    always_comb begin
      if (leaked) begin
        expected_pulse = cfg_q.lru_pulse;
      end else if (!head.plain && result_q[ENGINE_DEPTH-1].state == STATE_EXCITED) begin
        expected_pulse = head.tag.shelved ? cfg_q.shelved_pi_pulse : cfg_q.pi_pulse;
      end else begin
        expected_pulse = cfg_q.identity_pulse;
      end
    end

    // A herald's shelve is requested 1 + P + S cycles after its round's trigger request, the cycle
    // in which the herald window would have been requested plus two. A shot error withholds it or
    // cancels it in the channel, so it may be missing, but it never comes at another time.
    logic [SLOT_WIDTH+1:0] shelve_gap;
    logic [SLOT_WIDTH+1:0] shelve_wait_q;
    logic                  shelve_armed_q;
    logic                  shelve_due;
    logic                  shelve_request_q;

    assign shelve_gap = (SLOT_WIDTH + 2)'(cfg_q.pulse_slot) + (SLOT_WIDTH + 2)'(cfg_q.settle);
    assign shelve_due = shelve_armed_q && shelve_wait_q == '0;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        shelve_armed_q <= 1'b0;
        shelve_wait_q <= '0;
        shelve_request_q <= 1'b0;
      end else begin
        shelve_request_q <= trig_valid[q] && shelve_due && !member_halt[q];
        if (member_halt[q]) begin
          shelve_armed_q <= 1'b0;
        end else if (trig_valid[q] && !shelve_due && head_due && !head.plain && head.tag.shelved
                     && cfg_q.herald_enable) begin
          shelve_armed_q <= 1'b1;
          shelve_wait_q <= (shelve_gap == '0) ? (SLOT_WIDTH + 2)'(1) : shelve_gap;
        end else if (shelve_armed_q) begin
          shelve_armed_q <= shelve_wait_q != '0;
          shelve_wait_q <= shelve_wait_q - 1'b1;
        end
      end
    end

    // Property 5: a trigger request comes FEEDBACK_LATENCY - DRIVE_DEPTH after the last word of the
    // deciding window, and reaches the port DRIVE_DEPTH later unless the qubit is flushed or the
    // engine cancels it
    `AQ_ASSERT(a_trigger_after_window,
               trig_valid[q] && !shelve_due |-> last_word_q[TriggerAfterTag-1][q], clk_i, rst_n)
    `AQ_ASSERT(a_trigger_at_port,
               trig_valid[q] && !member_halt[q] ##1 !member_halt[q] && !trig_cancel[q]
               |=> drive_valid_o[q],
               clk_i, rst_n)
    `AQ_ASSERT(a_window_list_room, win_req[q] |-> 32'(list_count_q) < WindowListDepth || head_due,
               clk_i, rst_n)
    `AQ_ASSERT(a_lru_slot, head_due && plain_slot |-> trig_valid[q], clk_i, rst_n)
    `AQ_ASSERT(a_trigger_decided,
               trig_valid[q] && !shelve_due |-> head_due && (plain_slot || reset_usable), clk_i,
               rst_n)
    `AQ_ASSERT(a_trigger_pulse,
               trig_valid[q] && !shelve_due |-> trig[q].pulse == expected_pulse
               && !trig[q].phase_reset,
               clk_i, rst_n)
    `AQ_ASSERT(a_shelve_pulse,
               trig_valid[q] && shelve_due |-> trig[q].pulse == cfg_q.shelve_pulse
               && !trig[q].phase_reset,
               clk_i, rst_n)
    `AQ_ASSERT(a_cancel_shelve, trig_cancel[q] |-> shelve_request_q, clk_i, rst_n)
    `AQ_COVER(c_shelve_request, trig_valid[q] && shelve_due, clk_i, rst_n)
    `AQ_COVER(c_shelve_missing, shelve_due && !trig_valid[q], clk_i, rst_n)

    // Property 2: a release only when every member of the group arrived BARRIER_LATENCY before
    logic group_arrived;

    always_comb begin
      group_arrived = 1'b1;
      for (int m = 0; m < NUM_QUBITS; m++) begin
        if (qubit_cfg[m].group == qubit_cfg[q].group && !arrived[m]) begin
          group_arrived = 1'b0;
        end
      end
    end

    logic [BARRIER_LATENCY-1:0] group_arrived_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        group_arrived_q <= '0;
      end else begin
        group_arrived_q <= {group_arrived_q[BARRIER_LATENCY-2:0], group_arrived};
      end
    end

    `AQ_ASSERT(a_release_after_group, member_release[q] |-> group_arrived_q[BARRIER_LATENCY-1],
               clk_i, rst_n)

    // Property 1: a conditional reset's member arrives within (limit + 1) rounds of its first window
    // end plus RESULT_LATENCY + ENGINE_LATENCY, which keeps the group inside its bound. A shelved
    // reset's rounds are longer by the lead.
    logic [      SLOT_WIDTH+1:0] slot;
    logic [                31:0] round_length;
    logic [                31:0] allowed;
    logic                        accepted_reset_q;
    logic                        accepted_shelved_q;
    logic                        reset_pending_q;
    logic                        reset_open_q;
    logic [                31:0] reset_age_q;
    logic [WINDOW_LEN_WIDTH+2:0] to_end_q;

    assign slot = (SLOT_WIDTH + 2)'(qubit_cfg[q].pulse_slot) + (SLOT_WIDTH + 2)'(qubit_cfg[q].settle);
    assign round_length = 32'(FEEDBACK_LATENCY) + ((slot == '0) ? 32'd1 : 32'(slot))
        + 32'(qubit_cfg[q].herald_length)
        + (accepted_shelved_q ? 32'(qubit_cfg[q].shelve_lead) : 32'd0);
    assign allowed = (qubit_cfg[q].herald_enable ? (32'(qubit_cfg[q].retry_limit) + 32'd1) : 32'd0)
        * round_length + 32'(RESULT_LATENCY + ENGINE_LATENCY);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        accepted_reset_q <= 1'b0;
        accepted_shelved_q <= 1'b0;
        reset_pending_q <= 1'b0;
        reset_open_q <= 1'b0;
        reset_age_q <= '0;
        to_end_q <= '0;
      end else if (member_halt[q]) begin
        accepted_reset_q <= 1'b0;
        reset_pending_q <= 1'b0;
        reset_open_q <= 1'b0;
      end else begin
        // the window request is the first one after the acceptance, one cycle later or, when
        // shelved, the lead later
        if (meas_valid[q] && meas_ready[q] && meas[q].mode == MEAS_RESET) begin
          accepted_reset_q <= 1'b1;
          accepted_shelved_q <= meas[q].shelve;
        end else if (win_req[q] && !win_req_data[q].tag.herald) begin
          accepted_reset_q <= 1'b0;
        end
        if (win_req[q] && !win_req_data[q].tag.herald && accepted_reset_q) begin
          reset_pending_q <= 1'b1;
          to_end_q <= ($bits(
              to_end_q
          ))'(WINDOW_LEAD) + ($bits(
              to_end_q
          ))'(win_req_data[q].length) - ($bits(
              to_end_q
          ))'(1);
        end else if (reset_pending_q) begin
          to_end_q <= to_end_q - 1'b1;
          if (to_end_q == ($bits(to_end_q))'(1)) begin
            reset_pending_q <= 1'b0;
            reset_open_q <= 1'b1;
            reset_age_q <= '0;
          end
        end else if (reset_open_q) begin
          reset_age_q <= reset_age_q + 32'd1;
          if (engine_arrive[q]) begin
            reset_open_q <= 1'b0;
          end
        end
      end
    end

    `AQ_ASSERT(a_member_in_bound,
               reset_open_q && !engine_arrive[q] |-> reset_age_q + 32'd1 < allowed, clk_i, rst_n)

    // Property 3: discard follows the causes on every record kind, and an exhausted reset marks the
    // rest of its shot
    logic  exhausted_shot_q;
    shot_t exhausted_number_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        exhausted_shot_q   <= 1'b0;
        exhausted_number_q <= '0;
      end else if (record_valid[q] && record[q].causes.exhausted) begin
        exhausted_shot_q   <= 1'b1;
        exhausted_number_q <= record[q].shot;
      end else if (member_halt[q] || (record_valid[q] && record[q].shot != exhausted_number_q)) begin
        exhausted_shot_q <= 1'b0;
      end
    end

    `AQ_ASSERT(a_discard_measure,
               record_valid[q] && record[q].kind == REC_MEASURE |-> record[q].discard
               == (record[q].causes != '0),
               clk_i, rst_n)
    `AQ_ASSERT(a_discard_causes, record_valid[q] && record[q].causes != '0 |-> record[q].discard,
               clk_i, rst_n)
    `AQ_ASSERT(a_discard_other,
               record_valid[q] && (record[q].kind == REC_SHOT_ERROR || record[q].kind == REC_HALT)
               |-> record[q].discard,
               clk_i, rst_n)
    // A branch that hits a faulty result of any qubit marks its own shot
    logic hit_adc;
    logic hit_state;

    assign hit_adc = capture_rsp_valid[q] && capture_rsp[q].hit && capture_rsp[q].adc_fault;
    assign hit_state = capture_rsp_valid[q] && capture_rsp[q].hit
        && (capture_rsp[q].state == STATE_LEAKAGE || capture_rsp[q].state == STATE_AMBIGUOUS);

    `AQ_ASSERT(a_branch_adc, hit_adc && !member_halt[q] |=> lane_cause[q].adc, clk_i, rst_n)
    `AQ_ASSERT(a_branch_state, hit_state && !member_halt[q] |=> lane_cause[q].state, clk_i, rst_n)
    logic hit_adc_q;
    logic hit_state_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        hit_adc_q   <= 1'b0;
        hit_state_q <= 1'b0;
      end else begin
        hit_adc_q   <= hit_adc;
        hit_state_q <= hit_state;
      end
    end

    `AQ_ASSERT(a_branch_adc_cause, lane_cause[q].adc |-> hit_adc_q, clk_i, rst_n)
    `AQ_ASSERT(a_branch_state_cause, lane_cause[q].state |-> hit_state_q, clk_i, rst_n)
    // Shot error and halt records carry only the causes not yet reported, and always discard
    `AQ_ASSERT(a_exhausted_kept,
               record_valid[q] && exhausted_shot_q && record[q].shot == exhausted_number_q
               && (record[q].kind == REC_MEASURE || record[q].kind == REC_RESET)
               |-> record[q].causes.exhausted && record[q].discard,
               clk_i, rst_n)
  end

  // Property 5 for depletion triggers: a window with the flag requested in c ends in
  // E = c + WINDOW_LEAD + length - 1, and its trigger is on the readout port in E + depletion_delay
  // with the depletion pulse, unless a flush comes before that cycle. The delay is read at E. Windows
  // of a qubit never overlap, so their ends are kept in a list by request and their port cycles in a
  // line of one bit per cycle.
  localparam int unsigned EndListDepth = 4;
  localparam int unsigned EndListWidth = $clog2(EndListDepth);

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_depletion
    logic [                     31:0] end_q       [EndListDepth];
    logic [         EndListWidth-1:0] end_read_q;
    logic [         EndListWidth-1:0] end_write_q;
    logic [           EndListWidth:0] end_count_q;
    logic                             push;
    logic                             window_end;
    logic [DEPLETION_DELAY_WIDTH-1:0] delay;
    logic [    DEPLETION_DELAY_MAX:0] port_q;
    logic                             port_due;
    logic                             dropped_q;

    assign push = win_req[q] && win_deplete[q] && !member_halt[q];
    assign window_end = end_count_q != '0 && end_q[end_read_q] == cycle_q;
    assign delay = qubit_cfg[q].depletion_delay;
    assign port_due = port_q[0] || (window_end && delay == '0);

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        end_read_q <= '0;
        end_write_q <= '0;
        end_count_q <= '0;
        port_q <= '0;
        dropped_q <= 1'b0;
      end else begin
        dropped_q <= readout_valid_o[q] && !readout_ready_i[q] && !member_halt[q];
        // a flush in h keeps the trigger of h and drops every later one
        if (member_halt[q]) begin
          end_read_q <= '0;
          end_write_q <= '0;
          end_count_q <= '0;
          port_q <= '0;
        end else begin
          end_write_q <= end_write_q + EndListWidth'(push);
          end_read_q <= end_read_q + EndListWidth'(window_end);
          end_count_q <= end_count_q + (EndListWidth + 1)'(push) - (EndListWidth + 1)'(window_end);
          port_q <= port_q >> 1;
          if (window_end && delay != '0) begin
            port_q[delay-1] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        end_q[end_write_q] <= cycle_q + 32'(WINDOW_LEAD) + 32'(win_req_data[q].length) - 32'd1;
      end
    end

    `AQ_ASSERT(a_depletion_list_room, push |-> 32'(end_count_q) < EndListDepth || window_end, clk_i,
               rst_n)
    `AQ_ASSERT(a_depletion_end_order, end_count_q != '0 |-> end_q[end_read_q] >= cycle_q, clk_i,
               rst_n)
    `AQ_ASSERT(a_depletion_apart, window_end |-> (delay == '0) ? !port_q[0] : !port_q[delay], clk_i,
               rst_n)
    `AQ_ASSERT(a_depletion_port, readout_valid_o[q] == port_due, clk_i, rst_n)
    `AQ_ASSERT(a_depletion_pulse,
               readout_valid_o[q] |-> readout_pulse_o[q] == qubit_cfg[q].depletion_pulse, clk_i,
               rst_n)
    `AQ_ASSERT(a_depletion_fault, readout_fault[q] == dropped_q, clk_i, rst_n)
    `AQ_COVER(c_depletion_taken, readout_valid_o[q] && readout_ready_i[q], clk_i, rst_n)
    `AQ_COVER(c_depletion_dropped, readout_valid_o[q] && !readout_ready_i[q], clk_i, rst_n)
  end

  // Property 7: every lane trigger is at the port PLAY_LATENCY after its act. Lookups and plays
  // are seen as the lanes present them, LANE_ISSUE_DEPTH after the act, and each is followed to
  // its answer and its port cycle. A FEEDFORWARD hits when every source of its table has an entry
  // of the lane's shot and the index that the lane names, with the table enabled as the registers
  // hold it in that cycle.
  localparam int unsigned LaneToPort = PLAY_LATENCY - LANE_ISSUE_DEPTH;
  // a lookup's timeout or adc mark comes in the cycle after its port cycle
  localparam int unsigned LaneToCause = LaneToPort + 1;
  localparam int unsigned LaneToWord = FEEDFORWARD_DEPTH - 1;

  typedef struct packed {
    logic       valid;
    logic       ff;
    logic       hit;
    logic       fault;
    ff_table_t  table_id;
    drive_req_t request;
  } lane_trigger_t;

  logic [FF_TABLES-1:0] ff_enable_q;
  logic [LaneToPort-1:0][FF_TABLES-1:0] looked_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      ff_enable_q <= '0;
      looked_q <= '0;
    end else begin
      for (int t = 0; t < FF_TABLES; t++) begin
        ff_enable_q[t] <= ff_cfg[t].enable;
      end
      looked_q[0] <= '0;
      for (int q = 0; q < NUM_QUBITS; q++) begin
        if (ff_valid[q]) begin
          looked_q[0][ff_lookup[q].table_id] <= 1'b1;
        end
      end
      for (int k = 1; k < LaneToPort; k++) begin
        looked_q[k] <= looked_q[k-1];
      end
    end
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_lane_trigger
    ff_table_cfg_t                     lookup_cfg;
    lane_trigger_t                     presented;
    lane_trigger_t [    LaneToCause:1] trigger_q;
    logic          [    DRIVE_DEPTH:1] engine_q;
    drive_req_t    [    DRIVE_DEPTH:1] engine_request_q;
    logic                              cancelled_q;
    logic                              lane_due;
    logic                              engine_due;
    logic                              dropped_q;
    logic          [FF_CODE_WIDTH-1:0] code;
    pulse_id_t                         code_pulse;

    assign lookup_cfg = ff_cfg[ff_lookup[q].table_id];

    always_comb begin
      presented = '0;
      presented.valid = (play_valid[q] || ff_valid[q]) && !member_halt[q];
      presented.ff = ff_valid[q];
      presented.table_id = ff_lookup[q].table_id;
      presented.request = play[q];
      presented.hit = lookup_cfg.enable;
      for (int s = 0; s < MAX_QUBITS; s++) begin
        if (lookup_cfg.mask[s]) begin
          if (s >= NUM_QUBITS) begin
            presented.hit = 1'b0;
          end else begin
            if (!entry_valid[s] || entry[s].shot != ff_lookup[q].shot
                || entry[s].index != ff_lookup[q].index[s]
                || ff_lookup[q].index[s] == MEAS_INDEX_NONE) begin
              presented.hit = 1'b0;
            end
            if (entry_valid[s] && entry[s].adc_fault) begin
              presented.fault = 1'b1;
            end
          end
        end
      end
      // the lane's code comes from the word that its table read for the lookup
      code = ff_rdata[trigger_q[LaneToWord].table_id][FF_CODE_WIDTH*q+:FF_CODE_WIDTH];
      code_pulse = (code == '0) ? identity_pulse[q] : ff_pulse[q][code-1];
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        trigger_q <= '0;
        engine_q  <= '0;
        cancelled_q <= 1'b0;
      end else begin
        trigger_q[1] <= presented;
        for (int k = 2; k <= LaneToCause; k++) begin
          trigger_q[k] <= trigger_q[k-1];
          trigger_q[k].valid <= trigger_q[k-1].valid && !member_halt[q];
        end
        if (trigger_q[LaneToWord].ff) begin
          trigger_q[LaneToWord+1].request.pulse <= code_pulse;
          trigger_q[LaneToWord+1].request.phase_reset <= 1'b0;
        end
        // an engine cancel drops the trigger in the cycle before its port cycle
        engine_q[1] <= trig_valid[q] && !member_halt[q];
        for (int k = 2; k <= DRIVE_DEPTH; k++) begin
          engine_q[k] <= engine_q[k-1] && !member_halt[q] && !(k == DRIVE_DEPTH && trig_cancel[q]);
        end
        cancelled_q <= engine_q[DRIVE_DEPTH-1] && trig_cancel[q] && !member_halt[q];
      end
    end

    always_ff @(posedge clk_i) begin
      engine_request_q[1] <= trig[q];
      for (int k = 2; k <= DRIVE_DEPTH; k++) begin
        engine_request_q[k] <= engine_request_q[k-1];
      end
    end

    assign lane_due = trigger_q[LaneToPort].valid
        && (!trigger_q[LaneToPort].ff || trigger_q[LaneToPort].hit);
    assign engine_due = engine_q[DRIVE_DEPTH];

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        dropped_q <= 1'b0;
      end else begin
        dropped_q <= !member_halt[q] && ((drive_valid_o[q] && !drive_ready_i[q])
            || (lane_due && (engine_due || cancelled_q)));
      end
    end

    // the tables answer a hit with its trigger FEEDFORWARD_DEPTH after the lookup, and mark a miss
    // or a faulty source after the port cycle, unless a halt cancelled the lookup
    `AQ_ASSERT(a_ff_hit,
               ff_trig_valid[q] == (trigger_q[FEEDFORWARD_DEPTH].valid
                                    && trigger_q[FEEDFORWARD_DEPTH].ff
                                    && trigger_q[FEEDFORWARD_DEPTH].hit && !member_halt[q]),
               clk_i, rst_n)
    `AQ_ASSERT(a_ff_miss,
               ff_timeout[q] == (trigger_q[LaneToCause].valid && trigger_q[LaneToCause].ff
                                 && !trigger_q[LaneToCause].hit),
               clk_i, rst_n)
    `AQ_ASSERT(a_ff_adc,
               ff_adc[q] == (trigger_q[LaneToCause].valid && trigger_q[LaneToCause].ff
                             && trigger_q[LaneToCause].hit && trigger_q[LaneToCause].fault),
               clk_i, rst_n)
    // the port carries a lane trigger of an act PLAY_LATENCY ago or an engine trigger, and the
    // engine's wins a meeting. A lane trigger that met a cancelled engine trigger stays dropped.
    `AQ_ASSERT(a_lane_trigger_port, drive_valid_o[q] == ((lane_due && !cancelled_q) || engine_due),
               clk_i, rst_n)
    `AQ_ASSERT(a_engine_trigger_pulse,
               engine_due |-> drive_pulse_o[q] == engine_request_q[DRIVE_DEPTH].pulse
               && drive_phase_reset_o[q] == engine_request_q[DRIVE_DEPTH].phase_reset,
               clk_i, rst_n)
    `AQ_ASSERT(a_lane_trigger_pulse,
               lane_due && !engine_due && !cancelled_q
               |-> drive_pulse_o[q] == trigger_q[LaneToPort].request.pulse
               && drive_phase_reset_o[q] == trigger_q[LaneToPort].request.phase_reset,
               clk_i, rst_n)
    // a lane trigger is dropped only by a low ready or an engine trigger, never by another one
    `AQ_ASSERT(a_lane_trigger_fault, drive_fault[q] == dropped_q, clk_i, rst_n)
    `AQ_COVER(c_ff_hit_port, lane_due && trigger_q[LaneToPort].ff && !engine_due, clk_i, rst_n)
    `AQ_COVER(c_ff_engine_meeting, lane_due && trigger_q[LaneToPort].ff && engine_due, clk_i, rst_n)
  end

  // A table is open only while it is disabled and no lookup of it is in flight, and no host
  // access reaches a table that reads its RAM for lookups
  for (genvar t = 0; t < FF_TABLES; t++) begin : g_table
    logic in_flight;

    always_comb begin
      in_flight = 1'b0;
      for (int q = 0; q < NUM_QUBITS; q++) begin
        in_flight |= ff_valid[q] && ff_lookup[q].table_id == ff_table_t'(t);
      end
      for (int k = 0; k < LaneToPort; k++) begin
        in_flight |= looked_q[k][t];
      end
    end

    `AQ_ASSERT(a_ff_open, ff_open[t] |-> !ff_cfg[t].enable && !ff_enable_q[t] && !in_flight, clk_i,
               rst_n)
    `AQ_ASSERT(a_ff_ram_one_user, !(ff_host_req[t] && ff_enable_q[t]), clk_i, rst_n)
  end

  // Restart of a halted group dropped for a member's halt request in the command's cycle. The
  // group map is registered as in the group controller. A watchdog trip can't stand in for the
  // request, because the watchdog never trips while its group is halted.
  logic [NUM_QUBITS-1:0][NUM_QUBITS-1:0] member_q;
  logic [NUM_QUBITS-1:0]                 restart_dropped;
  logic [NUM_QUBITS-1:0]                 restart_dropped_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
      restart_dropped_q <= '0;
    end else begin
      for (int g = 0; g < NUM_QUBITS; g++) begin
        for (int q = 0; q < NUM_QUBITS; q++) begin
          member_q[g][q] <= 32'(qubit_cfg[q].group) == g;
        end
      end
      restart_dropped_q <= restart_dropped;
    end
  end

  for (genvar g = 0; g < NUM_QUBITS; g++) begin : g_group
    assign restart_dropped[g] = restart_cmd[g] && group_halted[g] && |(halt_req & member_q[g]);

    `AQ_ASSERT(a_dropped_restart_kept_halted,
               restart_dropped_q[g] |-> group_halted[g] && (member_restart & member_q[g]) == '0,
               clk_i, rst_n)
    `AQ_COVER(c_restart_dropped, restart_dropped[g], clk_i, rst_n)
  end

  // Property 4: in the write data of one run, each record's number follows the one before it by one
  // plus at most the drops counted so far
  logic [SEQ_WIDTH-1:0] drops_q;
  logic [SEQ_WIDTH-1:0] last_seq_q;
  logic                 chain_q;
  logic                 second_half_q;
  logic                 record_beat;
  logic [SEQ_WIDTH-1:0] beat_seq;
  logic [SEQ_WIDTH-1:0] delta;

  assign record_beat = m_axi_wvalid_o && m_axi_wready_i && !(stream_full_mode && second_half_q);
  assign beat_seq = wdata_sequence;
  assign delta = beat_seq - last_seq_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      drops_q <= '0;
      last_seq_q <= '0;
      chain_q <= 1'b0;
      second_half_q <= 1'b0;
    end else begin
      drops_q <= drops_q + SEQ_WIDTH'($countones(stream_drop));
      if (stream_start) begin
        chain_q <= 1'b0;
        second_half_q <= 1'b0;
      end else begin
        if (m_axi_wvalid_o && m_axi_wready_i && stream_full_mode) begin
          second_half_q <= !second_half_q;
        end
        if (record_beat) begin
          chain_q <= 1'b1;
          last_seq_q <= beat_seq;
        end
      end
    end
  end

  `AQ_ASSERT(a_sequence_step, record_beat && chain_q |-> delta != '0 && delta <= drops_q + 1'b1,
             clk_i, rst_n)

`endif

endmodule
