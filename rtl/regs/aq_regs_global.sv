// Global registers: identification, timebase, stream, decoder port, error summary, the interrupt
// and the tracking snapshot. The trace registers share the block's addresses but live in
// aq_regs_trace.
//
// Writes arrive on the execute bus and take effect at the end of that cycle, together with any
// hardware update of the same register. Where both touch one bit, hardware sets win over a
// software clear, and a counter event is added on top of a software load or clear. Reads sample
// the registers one cycle after issue into a single output word. The snapshot itself is kept by
// the tracker, and we only issue its request and read it back.

`include "aq_assert.svh"

module aq_regs_global
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned NUM_FEEDLINES = 2,
    parameter int unsigned QUBITS_PER_FEEDLINE = 8,
    localparam int unsigned NumQubits = NUM_FEEDLINES * QUBITS_PER_FEEDLINE,
    localparam int unsigned NumGroups = NumQubits
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // register bus
    input  logic                                                  wr_decode_i,
    input  reg_access_t                                           wr_decode_access_i,
    input  logic                                                  wr_valid_i,
    input  reg_data_t                                             wr_data_i,
    input  reg_data_t                                             wr_data_plus_one_i,
    output logic                                                  wr_refuse_o,
    input  logic                                                  rd_issue_i,
    input  reg_access_t                                           rd_issue_access_i,
    input  logic                                                  rd_sample_i,
    input  reg_access_t                                           rd_sample_access_i,
    output reg_data_t                                             rd_word_o,
    // configuration and commands
    output logic          [NUM_FEEDLINES-1:0][ROTATION_WIDTH-1:0] rotation_o,
    output timebase_cfg_t                                         timebase_cfg_o,
    output timebase_cmd_t                                         timebase_cmd_o,
    output stream_cfg_t                                           stream_cfg_o,
    output decoder_cfg_t                                          decoder_cfg_o,
    output logic                                                  dec_seq_load_o,
    output logic          [DECODER_SEQ_WIDTH-1:0]                 dec_seq_value_o,
    // status
    input  cause_t        [    NumQubits-1:0]                     cause_event_i,
    input  logic                                                  drop_i,
    input  logic          [    NumQubits-1:0]                     track_alarm_i,
    input  logic          [    NumQubits-1:0]                     error_qubit_i,
    input  logic          [             31:0]                     stream_head_i,
    input  logic                                                  stream_error_i,
    input  logic                                                  stream_busy_i,
    input  logic                                                  tail_error_i,
    input  logic          [DECODER_SEQ_WIDTH-1:0]                 dec_seq_i,
    input  logic          [                  7:0]                 dec_drop_count_i,
    input  logic          [                  1:0]                 dec_status_i,
    input  logic          [    NumGroups-1:0]                     group_halted_i,
    input  logic          [    NumQubits-1:0]                     qubit_idle_i,
    input  time_t                                                 now_i,
    input  shot_t                                                 shot_number_i,
    input  logic                                                  timebase_running_i,
    input  logic                                                  timebase_done_i,
    input  logic                                                  trace_done_i,
    output logic                                                  irq_o,
    // tracking snapshot
    output logic                                                  track_snap_o,
    output qubit_id_t                                             track_snap_qubit_o,
    input  track_snap_t                                           track_snap_i
);

  localparam int unsigned RotationBits = NUM_FEEDLINES * ROTATION_WIDTH;
  localparam int unsigned RingBaseLoBits = REG_DATA_WIDTH - RING_BASE_LO_LSB;
  localparam int unsigned RingBaseHiBits = AXI_ADDR_WIDTH - REG_DATA_WIDTH;
  localparam reg_data_t ConfigValue =
      reg_data_t'(NUM_FEEDLINES) | (reg_data_t'(QUBITS_PER_FEEDLINE) << 8) |
      (reg_data_t'(NumQubits) << 16);

  // The global block has no index
  logic unused_index;

  assign unused_index = ^{wr_decode_access_i.index, rd_issue_access_i.index,
                          rd_sample_access_i.index};

  // Write decode, registered in the decode cycle so that the execute cycle only gates it
  typedef struct packed {
    logic scratch;
    logic cmd;
    logic tb_source;
    logic tb_period;
    logic tb_repeat;
    logic tb_cmd;
    logic rotation;
    logic stream_ctrl;
    logic ring_base_lo;
    logic ring_base_hi;
    logic ring_size;
    logic stream_tail;
    logic drop_count;
    logic error_cause;
    logic int_status;
    logic int_enable;
    logic dec_ctrl;
    logic dec_mask;
    logic dec_herald;
    logic dec_drop_count;
    logic dec_seq;
    logic track_snap;
  } global_write_t;

  global_write_t select_d;
  global_write_t select_q;
  global_write_t write;

  always_comb begin
    select_d = '0;
    if (wr_decode_access_i.region == REGION_GLOBAL) begin
      unique case (wr_decode_access_i.offset)
        REG_SCRATCH: select_d.scratch = 1'b1;
        REG_CMD: select_d.cmd = 1'b1;
        REG_TB_SOURCE: select_d.tb_source = 1'b1;
        REG_TB_PERIOD: select_d.tb_period = 1'b1;
        REG_TB_REPEAT: select_d.tb_repeat = 1'b1;
        REG_TB_CMD: select_d.tb_cmd = 1'b1;
        REG_ROTATION: select_d.rotation = 1'b1;
        REG_STREAM_CTRL: select_d.stream_ctrl = 1'b1;
        REG_RING_BASE_LO: select_d.ring_base_lo = 1'b1;
        REG_RING_BASE_HI: select_d.ring_base_hi = 1'b1;
        REG_RING_SIZE: select_d.ring_size = 1'b1;
        REG_STREAM_TAIL: select_d.stream_tail = 1'b1;
        REG_DROP_COUNT: select_d.drop_count = 1'b1;
        REG_ERROR_CAUSE: select_d.error_cause = 1'b1;
        REG_INT_STATUS: select_d.int_status = 1'b1;
        REG_INT_ENABLE: select_d.int_enable = 1'b1;
        REG_DEC_CTRL: select_d.dec_ctrl = 1'b1;
        REG_DEC_MASK: select_d.dec_mask = 1'b1;
        REG_DEC_HERALD: select_d.dec_herald = 1'b1;
        REG_DEC_DROP_COUNT: select_d.dec_drop_count = 1'b1;
        REG_DEC_SEQ: select_d.dec_seq = 1'b1;
        default: select_d = '0;
      endcase
    end
    if (wr_decode_access_i.region == REGION_TRACK && wr_decode_access_i.offset == TRACK_SNAP) begin
      select_d.track_snap = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else if (wr_decode_i) begin
      select_q <= select_d;
    end
  end

  assign write = wr_valid_i ? select_q : '0;

  // Refusals
  logic stream_enable_q;
  logic stream_full_mode_q;
  logic ring_misaligned_q;
  logic refuse_tb_source;
  logic refuse_tb_cmd;
  logic refuse_stream_ctrl;
  logic refuse_ring;
  logic refuse_track_snap;
  logic ring_size_legal;

  assign ring_size_legal = (wr_data_i[RING_SIZE_WIDTH-1:0] >= RING_SIZE_WIDTH'(RING_SIZE_MIN)) &&
                           (wr_data_i[RING_SIZE_WIDTH-1:0] <= RING_SIZE_WIDTH'(RING_SIZE_MAX));

  assign refuse_tb_source = write.tb_source && (wr_data_i[1:0] == 2'd3);
  assign refuse_tb_cmd = write.tb_cmd && !$onehot0(wr_data_i[TB_CMD_SOFT_SHOT:TB_CMD_START]);
  assign refuse_stream_ctrl =
      write.stream_ctrl &&
      (stream_enable_q ? (wr_data_i[STREAM_FULL_MODE] != stream_full_mode_q) :
                         (wr_data_i[STREAM_ENABLE] && ring_misaligned_q));
  assign refuse_ring = (write.ring_base_lo || write.ring_base_hi || write.ring_size) &&
                       (stream_enable_q || (write.ring_size && !ring_size_legal));

  assign refuse_track_snap = write.track_snap && (32'(wr_data_i[QUBIT_ID_WIDTH-1:0]) >= NumQubits);

  assign wr_refuse_o = refuse_tb_source || refuse_tb_cmd || refuse_stream_ctrl || refuse_ring ||
                       refuse_track_snap;

  // Scratch, timebase and rotation
  reg_data_t scratch_q;
  shot_source_e tb_source_q;
  logic [31:0] tb_period_q;
  logic [31:0] tb_repeat_q;
  timebase_cmd_t tb_cmd_q;
  logic [RotationBits-1:0] rotation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scratch_q <= '0;
      tb_source_q <= SHOT_SOFTWARE;
      tb_period_q <= '0;
      tb_repeat_q <= '0;
      tb_cmd_q <= '0;
      rotation_q <= '0;
    end else begin
      if (write.scratch) begin
        scratch_q <= wr_data_i;
      end
      if (write.tb_source && !refuse_tb_source) begin
        tb_source_q <= shot_source_e'(wr_data_i[1:0]);
      end
      if (write.tb_period) begin
        tb_period_q <= wr_data_i;
      end
      if (write.tb_repeat) begin
        tb_repeat_q <= wr_data_i;
      end
      tb_cmd_q.start <= write.tb_cmd && !refuse_tb_cmd && wr_data_i[TB_CMD_START];
      tb_cmd_q.stop <= write.tb_cmd && !refuse_tb_cmd && wr_data_i[TB_CMD_STOP];
      tb_cmd_q.soft_shot <= write.tb_cmd && !refuse_tb_cmd && wr_data_i[TB_CMD_SOFT_SHOT];
      if (write.rotation) begin
        rotation_q <= wr_data_i[RotationBits-1:0];
      end
    end
  end

  for (genvar f = 0; f < NUM_FEEDLINES; f++) begin : g_rotation
    assign rotation_o[f] = rotation_q[f*ROTATION_WIDTH+:ROTATION_WIDTH];
  end

  assign timebase_cfg_o = '{source: tb_source_q, period: tb_period_q, repetitions: tb_repeat_q};
  assign timebase_cmd_o = tb_cmd_q;

  // Result stream
  logic [RingBaseLoBits-1:0] ring_base_lo_q;
  logic [RingBaseHiBits-1:0] ring_base_hi_q;
  logic [RING_SIZE_WIDTH-1:0] ring_size_q;
  logic [31:0] stream_tail_q;
  logic [RingBaseLoBits-1:0] ring_size_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_enable_q <= 1'b0;
      stream_full_mode_q <= 1'b0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q <= RING_SIZE_WIDTH'(RING_SIZE_MIN);
      stream_tail_q <= '0;
    end else begin
      if (write.stream_ctrl && !refuse_stream_ctrl) begin
        stream_enable_q <= wr_data_i[STREAM_ENABLE];
        stream_full_mode_q <= wr_data_i[STREAM_FULL_MODE];
      end
      if (write.ring_base_lo && !refuse_ring) begin
        ring_base_lo_q <= wr_data_i[REG_DATA_WIDTH-1:RING_BASE_LO_LSB];
      end
      if (write.ring_base_hi && !refuse_ring) begin
        ring_base_hi_q <= wr_data_i[RingBaseHiBits-1:0];
      end
      if (write.ring_size && !refuse_ring) begin
        ring_size_q <= wr_data_i[RING_SIZE_WIDTH-1:0];
      end
      if (write.stream_tail) begin
        stream_tail_q <= wr_data_i;
      end
    end
  end

  // Base bits below the ring size must be zero before the stream can be enabled. The check is
  // registered off the stored values, and the next write cannot execute before it has settled.
  always_comb begin
    for (int unsigned b = 0; b < RingBaseLoBits; b++) begin
      ring_size_mask[b] = (b + RING_BASE_LO_LSB) < 32'(ring_size_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_misaligned_q <= 1'b0;
    end else begin
      ring_misaligned_q <= |(ring_base_lo_q & ring_size_mask);
    end
  end

  assign stream_cfg_o = '{
          enable: stream_enable_q,
          full_mode: stream_full_mode_q,
          ring_base: {ring_base_hi_q, ring_base_lo_q, RING_BASE_LO_LSB'(0)},
          ring_size_log2: ring_size_q,
          tail: stream_tail_q
      };

  // Drop counter
  reg_data_t drop_count_q;
  reg_data_t drop_count_plus_one;

  assign drop_count_plus_one = saturating_increment(drop_count_q);
  logic counter_clear;
  logic error_clear;

  assign counter_clear = write.cmd && wr_data_i[CMD_COUNTER_CLEAR];
  assign error_clear   = write.cmd && wr_data_i[CMD_ERROR_CLEAR];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else begin
      drop_count_q <= counter_next(
          drop_count_q,
          drop_count_plus_one,
          drop_i,
          counter_clear,
          write.drop_count,
          wr_data_i,
          wr_data_plus_one_i
      );
    end
  end

  // Decoder port. The settings drive the port from cycle 3 of their write, and the counter load
  // leaves as a pulse in that cycle.
  logic dec_enable_q;
  logic [NumQubits-1:0] dec_mask_q;
  logic [NumQubits-1:0] dec_herald_q;
  logic dec_seq_load_q;
  logic [DECODER_SEQ_WIDTH-1:0] dec_seq_value_q;
  reg_data_t dec_drop_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec_enable_q <= 1'b0;
      dec_mask_q <= '0;
      dec_herald_q <= '0;
      dec_seq_load_q <= 1'b0;
      dec_seq_value_q <= '0;
      dec_drop_count_q <= '0;
    end else begin
      if (write.dec_ctrl) begin
        dec_enable_q <= wr_data_i[DEC_ENABLE_BIT];
      end
      if (write.dec_mask) begin
        dec_mask_q <= wr_data_i[NumQubits-1:0];
      end
      if (write.dec_herald) begin
        dec_herald_q <= wr_data_i[NumQubits-1:0];
      end
      dec_seq_load_q <= write.dec_seq;
      if (write.dec_seq) begin
        dec_seq_value_q <= wr_data_i[DECODER_SEQ_WIDTH-1:0];
      end
      if (counter_clear) begin
        dec_drop_count_q <= reg_data_t'(dec_drop_count_i);
      end else if (write.dec_drop_count) begin
        dec_drop_count_q <= saturating_add(wr_data_i, dec_drop_count_i);
      end else begin
        dec_drop_count_q <= saturating_add(dec_drop_count_q, dec_drop_count_i);
      end
    end
  end

  always_comb begin
    decoder_cfg_o = '0;
    decoder_cfg_o.enable = dec_enable_q;
    decoder_cfg_o.mask[NumQubits-1:0] = dec_mask_q;
    decoder_cfg_o.herald[NumQubits-1:0] = dec_herald_q;
  end

  assign dec_seq_load_o  = dec_seq_load_q;
  assign dec_seq_value_o = dec_seq_value_q;

  // Error causes seen on any qubit
  logic [ERROR_WIDTH-1:0] error_cause_q;
  logic [ERROR_WIDTH-1:0] error_cause_set;
  logic [ERROR_WIDTH-1:0] error_cause_clear;

  always_comb begin
    error_cause_set = '0;
    for (int unsigned q = 0; q < NumQubits; q++) begin
      error_cause_set[CAUSE_WIDTH-1:0] |= cause_event_i[q];
    end
    error_cause_set[ERROR_OVERFLOW_BIT] = drop_i;
    error_cause_set[ERROR_TRACK_BIT] = |track_alarm_i;
  end

  always_comb begin
    error_cause_clear = '0;
    if (error_clear) begin
      error_cause_clear = '1;
    end else if (write.error_cause) begin
      error_cause_clear = wr_data_i[ERROR_WIDTH-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_cause_q <= '0;
    end else begin
      error_cause_q <= (error_cause_q & ~error_cause_clear) | error_cause_set;
    end
  end

  // Interrupt sources, each on its rising edge
  logic [NumGroups-1:0] group_halted_q;
  logic stream_error_q;
  logic tail_error_q;
  logic timebase_done_q;
  logic trace_done_q;
  logic [INT_WIDTH-1:0] int_status_q;
  logic [INT_WIDTH-1:0] int_enable_q;
  logic [INT_WIDTH-1:0] int_set;
  logic [INT_WIDTH-1:0] int_clear;
  logic irq_q;

  assign int_set[INT_ERROR] = |error_cause_set;
  assign int_set[INT_GROUP_HALT] = |(group_halted_i & ~group_halted_q);
  assign int_set[INT_STREAM_ERROR] = (stream_error_i && !stream_error_q) ||
                                     (tail_error_i && !tail_error_q);
  assign int_set[INT_TIMEBASE_DONE] = timebase_done_i && !timebase_done_q;
  assign int_set[INT_TRACE_DONE] = trace_done_i && !trace_done_q;
  assign int_clear = write.int_status ? wr_data_i[INT_WIDTH-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_halted_q <= '0;
      stream_error_q <= 1'b0;
      tail_error_q <= 1'b0;
      timebase_done_q <= 1'b0;
      trace_done_q <= 1'b0;
      int_status_q <= '0;
      int_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      group_halted_q <= group_halted_i;
      stream_error_q <= stream_error_i;
      tail_error_q <= tail_error_i;
      timebase_done_q <= timebase_done_i;
      trace_done_q <= trace_done_i;
      int_status_q <= (int_status_q & ~int_clear) | int_set;
      if (write.int_enable) begin
        int_enable_q <= wr_data_i[INT_WIDTH-1:0];
      end
      irq_q <= |(int_status_q & int_enable_q);
    end
  end

  assign irq_o = irq_q;

  // NOW is latched whole when its low word is read, so the high word read later belongs to it
  time_t now_latch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_latch_q <= '0;
    end else if (rd_issue_i && (rd_issue_access_i.region == REGION_GLOBAL) &&
                 (rd_issue_access_i.offset == REG_NOW_LO)) begin
      now_latch_q <= now_i;
    end
  end

  // Tracking snapshot. The request leaves in the execute cycle, and the top registers it once
  // before the tracker takes the snapshot.
  assign track_snap_o = write.track_snap && !refuse_track_snap;
  assign track_snap_qubit_o = wr_data_i[QUBIT_ID_WIDTH-1:0];

  reg_data_t snap_value;

  always_comb begin
    snap_value = '0;
    unique case (rd_sample_access_i.offset)
      TRACK_SNAP: snap_value[QUBIT_ID_WIDTH-1:0] = track_snap_i.qubit;
      SNAP_STATUS: snap_value = track_status_word(track_snap_i.status);
      SNAP_TIME: snap_value = track_snap_i.time_low;
      SNAP_GROUND_I: snap_value = track_snap_i.centroid[STATE_GROUND].i;
      SNAP_GROUND_Q: snap_value = track_snap_i.centroid[STATE_GROUND].q;
      SNAP_EXCITED_I: snap_value = track_snap_i.centroid[STATE_EXCITED].i;
      SNAP_EXCITED_Q: snap_value = track_snap_i.centroid[STATE_EXCITED].q;
      SNAP_LEAKAGE_I: snap_value = track_snap_i.centroid[STATE_LEAKAGE].i;
      SNAP_LEAKAGE_Q: snap_value = track_snap_i.centroid[STATE_LEAKAGE].q;
      SNAP_B0_AB: snap_value = {track_snap_i.boundaries.b[0], track_snap_i.boundaries.a[0]};
      SNAP_B0_C: snap_value[COEF_WIDTH-1:0] = track_snap_i.boundaries.c[0];
      SNAP_B1_AB: snap_value = {track_snap_i.boundaries.b[1], track_snap_i.boundaries.a[1]};
      SNAP_B1_C: snap_value[COEF_WIDTH-1:0] = track_snap_i.boundaries.c[1];
      SNAP_B2_AB: snap_value = {track_snap_i.boundaries.b[2], track_snap_i.boundaries.a[2]};
      SNAP_B2_C: snap_value[COEF_WIDTH-1:0] = track_snap_i.boundaries.c[2];
      default: snap_value = '0;
    endcase
  end

  // Read sample
  reg_data_t read_value;
  reg_data_t rd_word_q;

  always_comb begin
    read_value = '0;
    unique case (rd_sample_access_i.offset)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_CONFIG: read_value = ConfigValue;
      REG_SCRATCH: read_value = scratch_q;
      REG_TB_SOURCE: read_value = reg_data_t'(tb_source_q);
      REG_TB_PERIOD: read_value = tb_period_q;
      REG_TB_REPEAT: read_value = tb_repeat_q;
      REG_TB_STATUS: read_value = {30'd0, timebase_done_i, timebase_running_i};
      REG_NOW_LO: read_value = now_latch_q[31:0];
      REG_NOW_HI: read_value = reg_data_t'(now_latch_q[TIME_WIDTH-1:32]);
      REG_SHOT_NUMBER: read_value = shot_number_i;
      REG_ROTATION: read_value = reg_data_t'(rotation_q);
      REG_STREAM_CTRL: read_value = {30'd0, stream_full_mode_q, stream_enable_q};
      REG_RING_BASE_LO: read_value = {ring_base_lo_q, RING_BASE_LO_LSB'(0)};
      REG_RING_BASE_HI: read_value = reg_data_t'(ring_base_hi_q);
      REG_RING_SIZE: read_value = reg_data_t'(ring_size_q);
      REG_STREAM_HEAD: read_value = stream_head_i;
      REG_STREAM_TAIL: read_value = stream_tail_q;
      REG_STREAM_STATUS: begin
        read_value[STREAM_STATUS_ERROR] = stream_error_i;
        read_value[STREAM_STATUS_BUSY] = stream_busy_i;
        read_value[STREAM_STATUS_TAIL_ERROR] = tail_error_i;
      end
      REG_DROP_COUNT: read_value = drop_count_q;
      REG_ERROR_CAUSE: read_value = reg_data_t'(error_cause_q);
      REG_ERROR_QUBIT: read_value = reg_data_t'(error_qubit_i);
      REG_INT_STATUS: read_value = reg_data_t'(int_status_q);
      REG_INT_ENABLE: read_value = reg_data_t'(int_enable_q);
      REG_GROUP_HALTED: read_value = reg_data_t'(group_halted_i);
      REG_QUBIT_IDLE: read_value = reg_data_t'(qubit_idle_i);
      REG_DEC_CTRL: read_value[DEC_ENABLE_BIT] = dec_enable_q;
      REG_DEC_MASK: read_value = reg_data_t'(dec_mask_q);
      REG_DEC_HERALD: read_value = reg_data_t'(dec_herald_q);
      REG_DEC_DROP_COUNT: read_value = dec_drop_count_q;
      REG_DEC_SEQ: read_value = reg_data_t'(dec_seq_i);
      REG_DEC_STATUS: begin
        read_value[DEC_STATUS_WAITING_BIT] = dec_status_i[0];
        read_value[DEC_STATUS_HELD_BIT] = dec_status_i[1];
      end
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rd_sample_i && (rd_sample_access_i.region == REGION_GLOBAL)) begin
      rd_word_q <= read_value;
    end else if (rd_sample_i && (rd_sample_access_i.region == REGION_TRACK)) begin
      rd_word_q <= snap_value;
    end
  end

  assign rd_word_o = rd_word_q;

  // Invariants
  `AQ_STATIC_ASSERT(s_rotation_fits, RotationBits <= REG_DATA_WIDTH)
  `AQ_STATIC_ASSERT(s_qubits_fit, NumQubits <= REG_DATA_WIDTH)
  `AQ_ASSERT_ONEHOT0(a_one_select, select_q, clk_i, rst_ni)
  `AQ_ASSERT_ONEHOT0(a_tb_cmd_onehot, tb_cmd_q, clk_i, rst_ni)
  `AQ_ASSERT(a_tb_cmd_pulse, |tb_cmd_q |=> !(|tb_cmd_q), clk_i, rst_ni)
  `AQ_ASSERT(a_snap_in_build, track_snap_o |-> 32'(track_snap_qubit_o) < NumQubits, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_snap_known, track_snap_o, clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  logic [RING_SIZE_WIDTH+AXI_ADDR_WIDTH-RING_BASE_LO_LSB:0] stream_setup;
  logic ring_size_ok;
  logic drop_counts;

  assign stream_setup = {stream_full_mode_q, ring_base_hi_q, ring_base_lo_q, ring_size_q};
  assign ring_size_ok = 32'(ring_size_q) inside {[RING_SIZE_MIN : RING_SIZE_MAX]};
  assign drop_counts  = drop_i && !write.drop_count && !counter_clear && !(&drop_count_q);

  `AQ_ASSERT(a_setup_frozen, stream_enable_q && $past(stream_enable_q) |-> $stable(stream_setup),
             clk_i, rst_ni)
  `AQ_ASSERT(a_ring_size_legal, ring_size_ok, clk_i, rst_ni)
  `AQ_ASSERT(a_drop_counted, drop_counts |=> drop_count_q == $past(drop_count_q) + 1'b1, clk_i,
             rst_ni)
  `AQ_ASSERT(a_error_set_wins, |error_cause_set |=> &(error_cause_q | ~$past(error_cause_set)),
             clk_i, rst_ni)
`endif
  `AQ_ASSERT(a_dec_seq_pulse, dec_seq_load_o |=> !dec_seq_load_o, clk_i, rst_ni)
  `AQ_ASSERT(a_irq_level, irq_o == $past(|(int_status_q & int_enable_q)), clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_irq_known, irq_o, clk_i, rst_ni)

endmodule
