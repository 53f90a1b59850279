// Sequencer lane of one qubit

`include "aq_assert.svh"

// A lane runs its qubit's program and acts each instruction in cycle T0 + timestamp, with the
// resulting play, lookup, measure and capture requests registered onto its outputs one cycle later.
// We never form T0 + timestamp. The lane counts the offset of the next cycle from T0 instead, so
// the prepare and head stages learn a cycle ahead, from a 25-bit compare, whether their word is
// due or late. Shots, barriers, conditional resets and taken jumps move T0 by reloading the count.

module aq_seq_lane
  import aq_pkg::*;
#(
    parameter int unsigned LANE  = 0,
    parameter int unsigned DEPTH = INSTR_DEPTH
) (
    input  logic                                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on this reset
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  time_t                                          now_i,
    input  logic                                           shot_strobe_i,
    input  shot_t                                          shot_number_i,
    // strobe ownership shared by the group
    output logic                                           strobe_held_o,
    input  logic                                           strobe_lose_i,
    // group commands and barrier
    input  logic                                           run_i,
    input  logic                                           stop_i,
    input  logic                                           halt_i,
    input  logic                                           restart_i,
    input  logic                                           release_i,
    // feedback capture port
    output logic                                           capture_valid_o,
    output capture_req_t                                   capture_o,
    input  logic                                           capture_rsp_valid_i,
    input  capture_rsp_t                                   capture_rsp_i,
    // engine
    output logic                                           meas_valid_o,
    output meas_req_t                                      meas_o,
    input  logic                                           meas_ready_i,
    input  logic                                           engine_busy_i,
    output logic                                           shot_start_o,
    output shot_t                                          shot_o,
    output logic                                           shot_end_o,
    output cause_t                                         cause_o,
    // drive
    output logic                                           play_valid_o,
    output drive_req_t                                     play_o,
    input  logic                                           drive_busy_i,
    // the qubit's active shelve pulse, played by a shelved measure
    input  pulse_id_t                                      shelve_pulse_i,
    // feedforward lookups and the source masks of the tables
    output logic                                           ff_valid_o,
    output ff_req_t                                        ff_o,
    input  logic         [  FF_TABLES-1:0][MAX_QUBITS-1:0] ff_mask_i,
    // the lane's own entry in the feedback network is stale from the next cycle
    output logic                                           entry_clear_o,
    // group controller
    output logic                                           arrive_o,
    output logic                                           halt_req_o,
    output halt_cause_e                                    halt_cause_o,
    output pc_t                                            halt_pc_o,
    // status
    output logic                                           running_o,
    output logic                                           halted_o,
    output logic                                           idle_o,
    output pc_t                                            pc_o,
    // host access to the instruction RAM, refused unless stopped or halted
    input  logic                                           host_req_i,
    input  logic                                           host_we_i,
    input  pc_t                                            host_addr_i,
    input  logic         [INSTR_WIDTH-1:0]                 host_wdata_i,
    output logic         [INSTR_WIDTH-1:0]                 host_rdata_o,
    output logic                                           host_error_o
);

  localparam int unsigned NumStates = 4;
  localparam int unsigned CounterWidth = $clog2(NUM_LOOP_COUNTERS);
  localparam int unsigned OffsetWidth = TIMESTAMP_WIDTH + 1;

  // Operand layouts, fields from bit 0 up and reserved bits above them
  typedef struct packed {
    logic      phase_reset;
    pulse_id_t pulse;
  } play_ops_t;

  typedef struct packed {
    logic        bin;
    logic        capture;
    logic        deplete;
    logic        shelve;
    logic        lru;
    meas_mode_e  mode;
    window_len_t length;
  } measure_ops_t;

  typedef struct packed {
    pc_t                           target;
    logic [NumStates-1:0]          states;
    logic [BRANCH_INDEX_WIDTH-1:0] index;
    qubit_id_t                     source;
  } branch_ops_t;

  typedef struct packed {
    pc_t                         target;
    logic [LOOP_COUNT_WIDTH-1:0] iterations;
    logic [CounterWidth-1:0]     counter;
  } count_ops_t;

  typedef struct packed {
    logic [MEAS_INDEX_WIDTH-1:0] count;
    qubit_id_t                   source;
  } advance_ops_t;

  // A table operand takes the low bits of the source field
  typedef struct packed {
    logic [BRANCH_INDEX_WIDTH-1:0]            index;
    logic [QUBIT_ID_WIDTH-FF_TABLE_WIDTH-1:0] reserved;
    ff_table_t                                table_id;
  } feedforward_ops_t;

  typedef logic [MEAS_INDEX_WIDTH-1:0] meas_index_t;

  // One instruction in the prepare or head stage
  typedef struct packed {
    instr_t      instr;
    pc_t         pc;
    halt_cause_e fault;
    logic        holds;
  } stage_t;

  typedef logic [OffsetWidth-1:0] offset_t;

  typedef enum logic [3:0] {
    LANE_STOPPED,
    LANE_RUN,
    LANE_BARRIER,
    LANE_RELEASE,
    LANE_DRAIN,
    LANE_SHOT_END,
    LANE_STROBE,
    LANE_HALTING,
    LANE_HALTED
  } lane_state_e;

  // The stage timing below is built for these values
  `AQ_STATIC_ASSERT(lane_in_range, LANE < MAX_QUBITS)
  `AQ_STATIC_ASSERT(depth_fits_pc, DEPTH <= 2 ** PC_WIDTH)
  `AQ_STATIC_ASSERT(issue_depth, LANE_ISSUE_DEPTH == 1)
  `AQ_STATIC_ASSERT(refetch_gap, REFETCH_GAP == 6)
  `AQ_STATIC_ASSERT(strobe_gap, STROBE_GAP == 2)
  `AQ_STATIC_ASSERT(release_gap, RELEASE_GAP == 2)
  `AQ_STATIC_ASSERT(branch_layout, $bits(branch_ops_t) == OPERAND_WIDTH)
  `AQ_STATIC_ASSERT(count_layout, $bits(count_ops_t) == OPERAND_WIDTH)
  `AQ_STATIC_ASSERT(state_set_width, NumStates == 2 ** $bits(qstate_e))
  `AQ_STATIC_ASSERT(measure_lru_bit, MEASURE_LRU_BIT == WINDOW_LEN_WIDTH + 1)
  `AQ_STATIC_ASSERT(measure_deplete_bit, MEASURE_DEPLETE_BIT == MEASURE_SHELVE_BIT + 1)
  `AQ_STATIC_ASSERT(measure_capture_bit, MEASURE_CAPTURE_BIT == MEASURE_DEPLETE_BIT + 1)
  `AQ_STATIC_ASSERT(measure_bin_bit, $bits(measure_ops_t) == MEASURE_BIN_BIT + 1)
  `AQ_STATIC_ASSERT(table_bit, $bits(advance_ops_t) == ADVANCE_TABLE_BIT)

  localparam int unsigned PlayBits = $bits(play_ops_t);
  localparam int unsigned MeasureBits = $bits(measure_ops_t);
  localparam int unsigned AdvanceBits = $bits(advance_ops_t);
  localparam int unsigned FeedforwardBits = $bits(feedforward_ops_t);

  lane_state_e state_q;
  lane_state_e state_d;

  // Time since T0
  offset_t next_offset;
  logic retime;
  logic retime_load;
  logic offset_flush;
  logic offset_prep_load;

  // Fetch
  logic pipe_active;
  logic fetch_read;
  logic queue_valid;
  instr_t queue_instr;
  pc_t queue_pc;
  logic queue_runoff;
  logic queue_target;
  halt_cause_e queue_fault;
  logic queue_holds;
  stage_t queue_stage;

  // Prepare stage
  logic prep_valid_q;
  stage_t prep_q;
  logic prep_load;
  logic prep_due;
  logic prep_late;

  // Head stage
  logic head_valid_q;
  stage_t head_q;
  logic head_due_q;
  logic head_late_q;
  logic head_due;
  logic head_late;
  logic head_load;
  logic head_ready;
  logic head_act;
  logic head_fault;
  logic head_legal;
  play_ops_t head_play;
  measure_ops_t head_measure;
  branch_ops_t head_branch;
  count_ops_t head_count;
  advance_ops_t head_advance;
  feedforward_ops_t head_feedforward;
  logic head_table_form;
  logic act_wait;
  logic act_play;
  logic act_measure;
  logic act_shelve;
  logic act_branch;
  logic act_count;
  logic act_advance;
  logic act_feedforward;
  logic meas_free;

  // Loops and jumps
  logic [NUM_LOOP_COUNTERS-1:0][LOOP_COUNT_WIDTH-1:0] loops_q;
  logic [LOOP_COUNT_WIDTH-1:0] loop_next;
  logic loop_again;
  logic [1:0] jump_age_q;
  logic jump_branch_q;
  pc_t jump_target_q;
  timestamp_t jump_ts_q;
  logic [NumStates-1:0] jump_states_q;
  logic jump_resolve;
  logic branch_hit;
  logic branch_taken;
  logic redirect;

  // Shots
  logic lane_stopped;
  logic lane_inactive;
  logic lane_waiting;
  logic take;
  shot_t take_shot;
  shot_t current_shot;
  logic strobe_missed;

  // Measure index, the capture index of a branch and the lookup indices of a feedforward
  meas_index_t meas_index;
  meas_index_t branch_index;
  logic count_clear;
  logic [MAX_QUBITS-1:0] advance_bases;
  meas_index_t base_step;
  logic [MAX_QUBITS-1:0][MEAS_INDEX_WIDTH-1:0] step_index;

  // Control
  logic stop_pending_q;
  logic stop_request;
  logic wait_stop_q;
  logic drain_armed_q;
  logic drain_done;
  logic release_load;
  logic release_take;
  logic clear;
  logic start;
  logic stop_now;
  logic pipe_flush;
  pc_t pc_q;

  // Registered outputs
  logic play_valid_q;
  drive_req_t play_q;
  logic ff_valid_q;
  logic ff_load;
  ff_req_t ff_q;
  logic meas_valid_q;
  logic meas_first_q;
  meas_req_t meas_q;
  logic capture_valid_q;
  capture_req_t capture_q;
  logic halt_req_q;
  halt_cause_e halt_cause_q;
  pc_t halt_pc_q;
  cause_t cause_q;

  // Host port
  logic host_grant;
  logic host_error_q;

  // Commands
  assign clear = halt_i || restart_i;
  assign start = state_q == LANE_STOPPED && run_i && !clear;
  assign stop_request = stop_pending_q || stop_i;
  assign stop_now = (state_q == LANE_SHOT_END && (wait_stop_q || stop_request))
      || (state_q == LANE_STROBE && stop_request);
  assign pipe_flush = clear || start || stop_now || redirect;
  assign offset_flush = (state_q == LANE_STOPPED && run_i) || stop_now
      || (jump_resolve && (!jump_branch_q || branch_taken));
  assign pipe_active = state_q inside {LANE_RUN, LANE_BARRIER, LANE_RELEASE, LANE_DRAIN,
                                       LANE_SHOT_END, LANE_STROBE};

  // Host port
  // The host gets the RAM only while the lane is stopped or halted and no run starts in the same
  // cycle. Any other request is refused here, so it can never meet a fetch.
  assign host_grant = host_req_i && state_q inside {LANE_STOPPED, LANE_HALTED} && !run_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_error_q <= 1'b0;
    end else begin
      host_error_q <= host_req_i && !host_grant;
    end
  end

  // Fetch
  aq_seq_fetch #(
      .DEPTH(DEPTH)
  ) u_fetch (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (pipe_active),
      .flush_i     (pipe_flush),
      .start_i     (start),
      .jump_i      (redirect),
      .jump_pc_i   (jump_target_q),
      .pop_i       (prep_load),
      .read_o      (fetch_read),
      .valid_o     (queue_valid),
      .instr_o     (queue_instr),
      .pc_o        (queue_pc),
      .runoff_o    (queue_runoff),
      .target_o    (queue_target),
      .host_req_i  (host_grant),
      .host_we_i   (host_we_i),
      .host_addr_i (host_addr_i),
      .host_wdata_i(host_wdata_i),
      .host_rdata_o(host_rdata_o)
  );

  // Decode of the queued word
  aq_seq_decode #(
      .DEPTH           (DEPTH),
      .PLAY_BITS       (PlayBits),
      .MEASURE_BITS    (MeasureBits),
      .ADVANCE_BITS    (AdvanceBits),
      .FEEDFORWARD_BITS(FeedforwardBits)
  ) u_decode (
      .opcode_i  (queue_instr.opcode),
      .operands_i(queue_instr.operands),
      .runoff_i  (queue_runoff),
      .fault_o   (queue_fault),
      .holds_o   (queue_holds)
  );

  always_comb begin
    queue_stage.instr = queue_instr;
    queue_stage.pc = queue_pc;
    queue_stage.fault = queue_fault;
    queue_stage.holds = queue_holds;
  end

  // T0 moves
  // A jump target that is not later than its jump reloads the count as it leaves the queue, which
  // is REFETCH_GAP - 2 cycles after the jump, so the target's own timestamp falls exactly
  // REFETCH_GAP after the jump. Like the count, the loads leave out the halt and restart inputs.
  assign retime = queue_target && queue_instr.timestamp <= jump_ts_q;
  assign offset_prep_load = queue_valid && pipe_active && !offset_flush
      && (!prep_valid_q || (prep_valid_q && state_q == LANE_RUN && !offset_flush
                            && (!head_valid_q || (head_act && !head_q.holds))));
  assign retime_load = offset_prep_load && retime;

  // Shot strobes, the count since T0, the measure index and the measure bases
  assign lane_stopped = state_q == LANE_STOPPED;
  assign lane_inactive = state_q inside {LANE_STOPPED, LANE_HALTED};
  assign lane_waiting = state_q == LANE_STROBE;

  aq_seq_shot u_shot (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .shot_strobe_i  (shot_strobe_i),
      .shot_number_i  (shot_number_i),
      .strobe_held_o  (strobe_held_o),
      .strobe_lose_i  (strobe_lose_i),
      .stopped_i      (lane_stopped),
      .inactive_i     (lane_inactive),
      .waiting_i      (lane_waiting),
      .run_i          (run_i),
      .start_i        (start),
      .restart_i      (restart_i),
      .clear_i        (clear),
      .stop_request_i (stop_request),
      .stop_now_i     (stop_now),
      .released_i     (release_load),
      .retime_i       (retime_load),
      .retime_ts_i    (queue_instr.timestamp),
      .measure_i      (act_measure),
      .advance_i      (advance_bases),
      .step_i         (base_step),
      .branch_source_i(head_branch.source),
      .branch_index_i (head_branch.index),
      .take_o         (take),
      .take_shot_o    (take_shot),
      .shot_o         (current_shot),
      .lost_o         (strobe_missed),
      .offset_o       (next_offset),
      .meas_index_o   (meas_index),
      .capture_index_o(branch_index),
      .step_index_o   (step_index)
  );

  // Prepare stage
  assign prep_load = queue_valid && pipe_active && !pipe_flush && (!prep_valid_q || head_load);
  assign prep_due = prep_q.fault == HALT_RUNOFF || next_offset >= offset_t'(prep_q.instr.timestamp);
  assign prep_late = next_offset > offset_t'(prep_q.instr.timestamp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_valid_q <= 1'b0;
    end else if (pipe_flush) begin
      prep_valid_q <= 1'b0;
    end else if (prep_load) begin
      prep_valid_q <= 1'b1;
    end else if (head_load) begin
      prep_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_load) begin
      prep_q <= queue_stage;
    end
  end

  // Head stage
  // T0 only moves while both stages are empty or the lane waits, when nothing enters the head,
  // so a due flag computed here stays right for the cycle it is used in.
  assign head_load = prep_valid_q && state_q == LANE_RUN && !pipe_flush
      && (!head_valid_q || (head_act && !head_q.holds));
  assign head_due = head_q.fault == HALT_RUNOFF || next_offset >= offset_t'(head_q.instr.timestamp);
  assign head_late = next_offset > offset_t'(head_q.instr.timestamp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_due_q   <= 1'b0;
      head_late_q  <= 1'b0;
    end else begin
      if (pipe_flush) begin
        head_valid_q <= 1'b0;
      end else if (head_load) begin
        head_valid_q <= 1'b1;
      end else if (head_act) begin
        head_valid_q <= 1'b0;
      end
      if (head_load) begin
        head_due_q  <= prep_due;
        head_late_q <= prep_late;
      end else begin
        head_due_q  <= head_valid_q && head_due;
        head_late_q <= head_valid_q && head_late;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= prep_q;
    end
  end

  // Act
  assign head_play = head_q.instr.operands[PlayBits-1:0];
  assign head_measure = head_q.instr.operands[MeasureBits-1:0];
  assign head_branch = head_q.instr.operands;
  assign head_count = head_q.instr.operands;
  assign head_advance = head_q.instr.operands[AdvanceBits-1:0];
  assign head_feedforward = head_q.instr.operands[FeedforwardBits-1:0];
  assign head_table_form = head_q.instr.operands[ADVANCE_TABLE_BIT];

  assign meas_free = !meas_valid_q || meas_ready_i;
  assign head_ready = head_valid_q && head_due_q && state_q == LANE_RUN && jump_age_q == '0;
  assign head_act = head_ready
      && (head_q.fault != HALT_NONE || head_q.instr.opcode != OP_MEASURE || meas_free);
  assign head_fault = head_act && head_q.fault != HALT_NONE;
  assign head_legal = head_act && head_q.fault == HALT_NONE;

  assign act_wait = head_legal && head_q.instr.opcode == OP_WAIT;
  assign act_play = head_legal && head_q.instr.opcode == OP_PLAY;
  assign act_measure = head_legal && head_q.instr.opcode == OP_MEASURE;
  assign act_shelve = act_measure && head_measure.shelve;
  assign act_branch = head_legal && head_q.instr.opcode == OP_BRANCH;
  assign act_count = head_legal && head_q.instr.opcode == OP_COUNT;
  assign act_advance = head_legal && head_q.instr.opcode == OP_ADVANCE;
  assign act_feedforward = head_legal && head_q.instr.opcode == OP_EXT;

  // Measure bases of an ADVANCE and lookup indices of a FEEDFORWARD, one saturating add per source
  assign base_step = head_q.instr.opcode == OP_EXT ? meas_index_t'(head_feedforward.index)
                                                   : head_advance.count;

  always_comb begin
    advance_bases = '0;
    if (act_advance) begin
      if (head_table_form) begin
        advance_bases = ff_mask_i[head_feedforward.table_id];
      end else begin
        advance_bases[head_advance.source] = 1'b1;
      end
    end
  end

  // Loop counters
  assign count_clear = clear || start || take;
  assign loop_next   = loops_q[head_count.counter] + 1'b1;
  assign loop_again  = loop_next < head_count.iterations;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loops_q <= '0;
    end else if (count_clear) begin
      loops_q <= '0;
    end else if (act_count) begin
      loops_q[head_count.counter] <= loop_again ? loop_next : '0;
    end
  end

  // Jumps
  // A jump resolves two cycles after it acts, when a branch has its answer, and a count waits
  // as long so that every taken jump reaches its target exactly REFETCH_GAP after acting.
  assign jump_resolve = jump_age_q == 2'd2;
  assign branch_hit = capture_rsp_valid_i && capture_rsp_i.hit;
  assign branch_taken = branch_hit && jump_states_q[capture_rsp_i.state];
  assign redirect = jump_resolve && !clear && (!jump_branch_q || branch_taken);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jump_age_q <= '0;
      jump_branch_q <= 1'b0;
    end else if (clear) begin
      jump_age_q <= '0;
    end else if (act_branch || (act_count && loop_again)) begin
      jump_age_q <= 2'd1;
      jump_branch_q <= act_branch;
    end else if (jump_age_q != '0) begin
      jump_age_q <= jump_resolve ? 2'd0 : jump_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_branch || act_count) begin
      jump_target_q <= act_branch ? head_branch.target : head_count.target;
      jump_ts_q <= head_q.instr.timestamp;
      jump_states_q <= head_branch.states;
    end
  end

  // Waits and stops
  assign release_load = release_i
      && (state_q == LANE_BARRIER || (state_q == LANE_RELEASE && !meas_valid_q));
  assign release_take = release_load && !clear;
  assign drain_done = state_q == LANE_DRAIN && drain_armed_q
      && !engine_busy_i && !drive_busy_i && !meas_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_pending_q <= 1'b0;
      wait_stop_q <= 1'b0;
      drain_armed_q <= 1'b0;
    end else begin
      if (clear || stop_now || state_q inside {LANE_STOPPED, LANE_HALTED}) begin
        stop_pending_q <= 1'b0;
      end else if (stop_i) begin
        stop_pending_q <= 1'b1;
      end
      if (act_wait) begin
        wait_stop_q <= head_q.instr.operands[0];
      end
      drain_armed_q <= state_q == LANE_DRAIN;
    end
  end

  // Lane state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      LANE_STOPPED: begin
        if (run_i) begin
          state_d = LANE_RUN;
        end
      end
      LANE_RUN: begin
        if (head_fault) begin
          state_d = LANE_HALTING;
        end else if (act_wait) begin
          state_d = LANE_DRAIN;
        end else if (head_legal && head_q.holds) begin
          state_d = head_q.instr.opcode == OP_BARRIER ? LANE_BARRIER : LANE_RELEASE;
        end
      end
      LANE_BARRIER, LANE_RELEASE: begin
        if (release_take) begin
          state_d = LANE_RUN;
        end
      end
      LANE_DRAIN: begin
        if (drain_done) begin
          state_d = LANE_SHOT_END;
        end
      end
      LANE_SHOT_END: begin
        state_d = stop_now ? LANE_STOPPED : LANE_STROBE;
      end
      LANE_STROBE: begin
        if (stop_now) begin
          state_d = LANE_STOPPED;
        end else if (take) begin
          state_d = LANE_RUN;
        end
      end
      LANE_HALTING, LANE_HALTED: begin
      end
      default: state_d = LANE_STOPPED;
    endcase
    if (restart_i) begin
      state_d = LANE_STOPPED;
    end
    if (halt_i) begin
      state_d = LANE_HALTED;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= LANE_STOPPED;
    end else begin
      state_q <= state_d;
    end
  end

  // Requests
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      play_valid_q <= 1'b0;
      ff_valid_q <= 1'b0;
      meas_valid_q <= 1'b0;
      meas_first_q <= 1'b0;
      capture_valid_q <= 1'b0;
      halt_req_q <= 1'b0;
      halt_cause_q <= HALT_NONE;
      halt_pc_q <= '0;
      cause_q <= '0;
      pc_q <= '0;
    end else begin
      play_valid_q <= (act_play || act_shelve) && !clear;
      ff_valid_q <= act_feedforward && !clear;
      capture_valid_q <= act_branch && !clear;
      halt_req_q <= head_fault && !clear;
      meas_first_q <= act_measure && !clear;
      if (clear) begin
        meas_valid_q <= 1'b0;
      end else if (act_measure) begin
        meas_valid_q <= 1'b1;
      end else if (meas_ready_i) begin
        meas_valid_q <= 1'b0;
      end
      if (head_fault) begin
        halt_cause_q <= head_q.fault;
        halt_pc_q <= head_q.pc;
      end

      cause_q <= '0;
      cause_q.late <= !clear
          && ((head_legal && head_late_q && head_q.instr.opcode != OP_WAIT)
              || (meas_valid_q && meas_first_q && !meas_ready_i)
              || (take && strobe_missed));
      cause_q.timeout <= !clear && jump_resolve && jump_branch_q && !branch_hit;
      cause_q.adc <= !clear && jump_resolve && jump_branch_q && branch_hit
          && capture_rsp_i.adc_fault;
      cause_q.state <= !clear && jump_resolve && jump_branch_q && branch_hit
          && capture_rsp_i.state inside {STATE_LEAKAGE, STATE_AMBIGUOUS};

      if (restart_i || start) begin
        pc_q <= '0;
      end else if (head_act) begin
        pc_q <= head_q.pc;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // A shelved measure takes the drive slot of its act cycle like a PLAY
    if (act_play) begin
      play_q <= '{pulse: head_play.pulse, phase_reset: head_play.phase_reset};
    end else if (act_shelve) begin
      play_q <= '{pulse: shelve_pulse_i, phase_reset: 1'b0};
    end
    if (act_measure) begin
      meas_q <= '{
          length: head_measure.length,
          mode: head_measure.mode,
          lru: head_measure.lru,
          shelve: head_measure.shelve,
          deplete: head_measure.deplete,
          capture: head_measure.capture,
          bin: head_measure.bin,
          index: meas_index
      };
    end
    if (act_branch) begin
      capture_q <= '{source: head_branch.source, shot: current_shot, index: branch_index};
    end
  end

  // The lookup loads in every cycle that a FEEDFORWARD waits in the head, so the wide register's
  // enable comes from registers alone. Its last load is the act cycle's, and ff_valid_o marks it.
  assign ff_load = head_valid_q && head_q.instr.opcode == OP_EXT;

  always_ff @(posedge clk_i) begin
    if (ff_load) begin
      ff_q <= '{table_id: head_feedforward.table_id, shot: current_shot, index: step_index};
    end
  end

  // Outputs
  // A shelve goes out only with a measure request that the engine takes in its first cycle. The
  // shelve of a late request would land in the qubit's previous window, so its slot is given up.
  assign play_valid_o = play_valid_q && !(meas_first_q && meas_q.shelve && !meas_ready_i);
  assign play_o = play_q;
  assign ff_valid_o = ff_valid_q;
  assign ff_o = ff_q;
  assign meas_valid_o = meas_valid_q;
  assign meas_o = meas_q;
  assign capture_valid_o = capture_valid_q;
  assign capture_o = capture_q;
  assign halt_req_o = halt_req_q;
  assign halt_cause_o = halt_cause_q;
  assign halt_pc_o = halt_pc_q;
  assign cause_o = cause_q;

  assign shot_start_o = take;
  assign shot_o = take ? take_shot : current_shot;
  assign shot_end_o = state_q == LANE_SHOT_END;
  assign entry_clear_o = take || stop_now;

  // At the barrier of a conditional reset the engine arrives for the member, once the reset is done
  assign arrive_o = state_q inside {LANE_STOPPED, LANE_HALTED, LANE_BARRIER};
  assign running_o = !(state_q inside {LANE_STOPPED, LANE_HALTED});
  assign halted_o = state_q == LANE_HALTED;
  assign idle_o = !engine_busy_i && !drive_busy_i && state_q inside {LANE_STOPPED, LANE_HALTED};
  assign pc_o = pc_q;
  assign host_error_o = host_error_q;

  // Checks
  // The offsets count cycles, which holds only while now_i steps by one every cycle
  `AQ_ASSERT(now_steps, now_i != '0 |-> now_i == $past(now_i) + 1'b1, clk_i, rst_ni)
  `AQ_ASSERT(target_on_time, prep_load && queue_target |-> $past(redirect, 2), clk_i, rst_ni)
  `AQ_ASSERT(host_grant_quiet, host_grant |-> !fetch_read && !pipe_active, clk_i, rst_ni)
  `AQ_ASSERT(host_refused_running,
             host_req_i && !(state_q inside {LANE_STOPPED, LANE_HALTED}) |=> host_error_o, clk_i,
             rst_ni)
  `AQ_ASSERT(host_refused_run, host_req_i && run_i |=> host_error_o, clk_i, rst_ni)
  `AQ_ASSERT(host_error_answers, host_error_o |-> $past(host_req_i), clk_i, rst_ni)
  `AQ_ASSERT(none_never_hits,
             capture_valid_o && capture_o.index == MEAS_INDEX_NONE |=> !branch_hit, clk_i, rst_ni)

  `AQ_ASSERT(meas_held, meas_valid_o && !meas_ready_i && !clear |=> meas_valid_o && $stable(meas_o),
             clk_i, rst_ni)
  `AQ_ASSERT(capture_answered,
             capture_valid_o && !clear |=> capture_rsp_valid_i || halt_i || restart_i, clk_i,
             rst_ni)
  `AQ_ASSERT(capture_asked, capture_rsp_valid_i |-> $past(capture_valid_o), clk_i, rst_ni)
  `AQ_ASSERT(halt_req_single, halt_req_o |=> !halt_req_o, clk_i, rst_ni)
  `AQ_ASSERT(acted_measure_clean,
             act_measure |-> head_q.instr.operands[OPERAND_WIDTH-1:MeasureBits] == '0, clk_i,
             rst_ni)
  `AQ_ASSERT(acted_advance_clean,
             act_advance |-> head_q.instr.operands[OPERAND_WIDTH-1:AdvanceBits+1] == '0, clk_i,
             rst_ni)
  `AQ_ASSERT(acted_table_clean, act_advance && head_table_form |-> head_feedforward.reserved == '0,
             clk_i, rst_ni)
  `AQ_ASSERT(
      acted_feedforward_subop,
      act_feedforward |-> head_q.instr.operands[EXT_SUBOP_LSB+:EXT_SUBOP_WIDTH] == EXT_FEEDFORWARD,
      clk_i, rst_ni)
  `AQ_ASSERT(acted_feedforward_clean,
             act_feedforward |-> head_q.instr.operands[EXT_SUBOP_LSB-1:FeedforwardBits] == '0,
             clk_i, rst_ni)
  `AQ_ASSERT(acted_feedforward_gap, act_feedforward |-> head_feedforward.reserved == '0, clk_i,
             rst_ni)
  `AQ_ASSERT(feedforward_loaded, act_feedforward |-> ff_load, clk_i, rst_ni)
  `AQ_ASSERT(shot_edges_apart, !(shot_start_o && shot_end_o), clk_i, rst_ni)
  `AQ_ASSERT(
      quiet_when_halted,
      halted_o |-> !(play_valid_o || ff_valid_o || meas_valid_o || capture_valid_o) && !halt_req_o,
      clk_i, rst_ni)
  `AQ_ASSERT(no_cause_when_halted, halted_o |-> cause_o == '0, clk_i, rst_ni)
  `AQ_ASSERT(head_waits_in_run, head_valid_q |-> state_q inside {LANE_RUN, LANE_HALTING}, clk_i,
             rst_ni)
  `AQ_ASSERT(one_output_per_act, $onehot0({play_valid_o && !meas_first_q, ff_valid_o, meas_first_q,
                                           capture_valid_o, halt_req_o}), clk_i, rst_ni)
  `AQ_ASSERT(shelve_with_measure, meas_first_q && meas_o.shelve |-> play_valid_o == meas_ready_i
             && !play_o.phase_reset, clk_i, rst_ni)
  `AQ_ASSERT(play_with_shelved_measure, play_valid_o && meas_first_q |-> meas_o.shelve, clk_i,
             rst_ni)
  `AQ_ASSERT_KNOWN(state_known, state_q, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(outputs_known, {play_valid_o, ff_valid_o, meas_valid_o, capture_valid_o,
                                   halt_req_o, cause_o, shot_start_o, shot_end_o, arrive_o, idle_o,
                                   entry_clear_o}, clk_i, rst_ni)
  `AQ_ASSERT(entry_clear_drained,
             entry_clear_o |-> state_q inside {LANE_SHOT_END, LANE_STROBE} && !meas_valid_q, clk_i,
             rst_ni)

  `AQ_COVER(acted_late, cause_o.late, clk_i, rst_ni)
  `AQ_COVER(branch_timeout, cause_o.timeout, clk_i, rst_ni)
  `AQ_COVER(jump_moves_t0, prep_load && retime, clk_i, rst_ni)
  `AQ_COVER(jump_keeps_t0, prep_load && queue_target && !retime, clk_i, rst_ni)
  `AQ_COVER(ran_off, head_fault && head_q.fault == HALT_RUNOFF, clk_i, rst_ni)
  `AQ_COVER(meas_refused, meas_valid_o && !meas_ready_i, clk_i, rst_ni)
  `AQ_COVER(lru_requested, meas_valid_o && meas_o.lru, clk_i, rst_ni)
  `AQ_COVER(shelve_requested, meas_first_q && meas_o.shelve, clk_i, rst_ni)
  `AQ_COVER(shelve_given_up, meas_first_q && meas_o.shelve && !meas_ready_i, clk_i, rst_ni)
  `AQ_COVER(shelve_reset_requested, meas_first_q && meas_o.shelve && meas_o.mode == MEAS_RESET,
            clk_i, rst_ni)
  `AQ_COVER(lru_reset_requested, meas_valid_o && meas_o.lru && meas_o.mode == MEAS_RESET, clk_i,
            rst_ni)
  `AQ_COVER(host_refused, host_req_i && !host_grant, clk_i, rst_ni)
  `AQ_COVER(feedforward_late, ff_valid_o && cause_o.late, clk_i, rst_ni)
  `AQ_COVER(table_advance, act_advance && head_table_form, clk_i, rst_ni)
  `AQ_COVER(feedforward_after_advance, act_feedforward && $past(act_advance), clk_i, rst_ni)
  `AQ_COVER(entry_cleared_at_stop, entry_clear_o && stop_now, clk_i, rst_ni)

endmodule
