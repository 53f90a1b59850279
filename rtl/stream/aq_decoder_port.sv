// Decoder port: an AXI4-Stream master with one beat per served result and per abandoned window
//
// Each result that the settings pass in its arrival cycle, and each halt beat in the cycle after
// its halt, enters its qubit's queue of two, shared with the result stream's staging code. The
// arbiter's grant is the FIFO write, where the beat takes its sequence number, and the granted beat
// lands in the stage's move register, which serves as the FIFO's newest entry. An empty FIFO passes
// that entry straight to the port slice, so a beat reaches the port three cycles after its result.

`include "aq_assert.svh"

module aq_decoder_port
  import aq_pkg::*;
#(
    parameter  int unsigned NUM_QUBITS = 16,
    localparam int unsigned DropCountWidth = $clog2(NUM_QUBITS + 1)
) (
    input  logic                                               clk_i,
    // verilator lint_off SYNCASYNCNET // the assertions' disable iff reads the asynchronous reset
    input  logic                                               rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  decoder_cfg_t                                       cfg_i,
    input  time_t                                              now_i,
    // results as their engines receive them, with the lane's shot and the engine's causes
    input  logic             [        NUM_QUBITS-1:0]          result_valid_i,
    input  result_t          [        NUM_QUBITS-1:0]          result_i,
    input  shot_t            [        NUM_QUBITS-1:0]          shot_i,
    input  cause_t           [        NUM_QUBITS-1:0]          causes_i,
    // group halts and restart flushes, with the windows each engine has outstanding
    input  logic             [        NUM_QUBITS-1:0]          halt_i,
    input  decoder_pending_t [        NUM_QUBITS-1:0]          lane_window_i,
    input  decoder_pending_t [        NUM_QUBITS-1:0]          herald_window_i,
    // sequence counter and drops, for the registers
    input  logic                                               seq_load_i,
    input  logic             [ DECODER_SEQ_WIDTH-1:0]          seq_value_i,
    output logic             [ DECODER_SEQ_WIDTH-1:0]          seq_o,
    output logic             [    DropCountWidth-1:0]          drop_count_o,
    output logic             [                   1:0]          status_o,
    // AXI4-Stream master
    output logic                                               dec_tvalid_o,
    input  logic                                               dec_tready_i,
    output logic             [DECODER_DATA_WIDTH-1:0]          dec_tdata_o
);

  localparam int unsigned Depth = DECODER_FIFO_DEPTH;
  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned PointerWidth = AddrWidth + 1;

  typedef logic [DECODER_SEQ_WIDTH-1:0] seq_t;
  typedef logic [PointerWidth-1:0] pointer_t;

  // A beat as it waits in a queue, before it has its number
  typedef struct packed {
    logic halt;
    cause_t causes;
    logic shelved;
    logic herald;
    logic adc_fault;
    qstate_e state;
    logic [MEAS_INDEX_WIDTH-1:0] index;
    qubit_id_t qubit;
    shot_t shot;
    time_t timestamp;
  } entry_t;

  typedef struct packed {
    seq_t   seq;
    entry_t entry;
  } slot_t;

  `AQ_STATIC_ASSERT(s_qubit_count, NUM_QUBITS >= 1 && NUM_QUBITS <= MAX_QUBITS)
  `AQ_STATIC_ASSERT(s_queue_depth, DECODER_QUEUE_DEPTH == 2)
  `AQ_STATIC_ASSERT(s_fifo_power, Depth == 2 ** AddrWidth)
  `AQ_STATIC_ASSERT(s_beat_width, $bits(slot_t) + 7 == DECODER_DATA_WIDTH)

  // Timestamp bases. NOW counts every cycle, so the registered copies are exact.
  time_t result_base_q;
  time_t halt_time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_base_q <= '0 - TIME_WIDTH'(RESULT_LATENCY - 1);
      halt_time_q   <= '0;
    end else begin
      result_base_q <= now_i - TIME_WIDTH'(RESULT_LATENCY - 2);
      halt_time_q   <= now_i;
    end
  end

  // Beats of each qubit
  logic   [NUM_QUBITS-1:0] push;
  entry_t [NUM_QUBITS-1:0] push_entry;

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_qubit
    logic             result_wanted;
    entry_t           result_entry;
    logic             halt_q;
    decoder_pending_t lane_q;
    decoder_pending_t herald_q;
    cause_t           halt_causes_q;
    shot_t            halt_shot_q;
    logic             herald_counts;
    decoder_pending_t window;
    logic             halt_wanted;
    entry_t           halt_entry;

    // Result in its arrival cycle
    assign result_wanted = result_valid_i[q] && cfg_i.enable && cfg_i.mask[q] &&
                           (!result_i[q].tag.herald || cfg_i.herald[q]);

    always_comb begin
      result_entry           = '0;
      result_entry.timestamp = result_base_q - time_t'(result_i[q].length);
      result_entry.shot      = shot_i[q];
      result_entry.qubit     = qubit_id_t'(q);
      result_entry.index     = result_i[q].tag.index;
      result_entry.state     = result_i[q].state;
      result_entry.adc_fault = result_i[q].adc_fault;
      result_entry.herald    = result_i[q].tag.herald;
      result_entry.shelved   = result_i[q].tag.shelved;
      result_entry.causes    = causes_i[q];
    end

    // Halt beat, from the engine as it was in the halt cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        halt_q <= 1'b0;
      end else begin
        halt_q <= halt_i[q];
      end
    end

    always_ff @(posedge clk_i) begin
      if (halt_i[q]) begin
        lane_q        <= lane_window_i[q];
        herald_q      <= herald_window_i[q];
        halt_causes_q <= causes_i[q];
        halt_shot_q   <= shot_i[q];
      end
    end

    // An open herald is older than any lane window beside it, which can only be a request that
    // waits for the engine. Without its herald bit the herald does not count, and the lane window
    // is then the oldest.
    assign herald_counts = herald_q.valid && cfg_i.herald[q];
    assign window = herald_counts ? herald_q : lane_q;
    assign halt_wanted = halt_q && window.valid && cfg_i.enable && cfg_i.mask[q];

    always_comb begin
      halt_entry           = '0;
      halt_entry.timestamp = halt_time_q;
      halt_entry.shot      = halt_shot_q;
      halt_entry.qubit     = qubit_id_t'(q);
      halt_entry.index     = window.index;
      halt_entry.herald    = window.herald;
      halt_entry.shelved   = window.shelved;
      halt_entry.causes    = halt_causes_q;
      halt_entry.causes.halt = 1'b1;
      halt_entry.halt      = 1'b1;
    end

    assign push[q] = result_wanted || halt_wanted;
    assign push_entry[q] = halt_q ? halt_entry : result_entry;

    // The flush keeps every result of the qubit away from its engine in the halt cycle and the next
    `AQ_ASSERT(a_result_not_flushed, result_valid_i[q] |-> !halt_i[q] && !halt_q, clk_i, rst_ni)
  end

  // Queues and arbiter
  logic                  space;
  logic                  grant;
  logic                  move_valid;
  entry_t                move_entry;
  logic [NUM_QUBITS-1:0] stage_drop;
  logic                  stage_pending;

  aq_stream_stage #(
      .NUM_QUBITS(NUM_QUBITS),
      .item_t    (entry_t)
  ) u_stage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .record_valid_i(push),
      .record_i      (push_entry),
      .space_i       (space),
      .grant_o       (grant),
      .move_valid_o  (move_valid),
      .move_record_o (move_entry),
      .drop_o        (stage_drop),
      .pending_o     (stage_pending)
  );

  // Drops, counted two cycles after they happen
  logic [DropCountWidth-1:0] drop_count_d;
  logic [DropCountWidth-1:0] drop_count_q;

  always_comb begin
    drop_count_d = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      drop_count_d += DropCountWidth'(stage_drop[q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_q <= '0;
    end else begin
      drop_count_q <= drop_count_d;
    end
  end

  assign drop_count_o = drop_count_q;

  // Sequence numbers, given at the grant. A load takes effect in its own cycle, so a beat written
  // with it takes the loaded number.
  seq_t seq_q;
  seq_t seq_base;
  seq_t move_seq_q;

  assign seq_base = seq_load_i ? seq_value_i : seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else begin
      seq_q <= seq_base + seq_t'(grant) + seq_t'(drop_count_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant) begin
      move_seq_q <= seq_base;
    end
  end

  assign seq_o = seq_q;

  // FIFO
  slot_t    storage_q    [Depth];
  pointer_t write_ptr_q;
  pointer_t read_ptr_q;
  pointer_t reserved_q;
  slot_t    incoming;
  logic     storage_empty;
  logic     slice_valid;
  logic     slice_ready;
  slot_t    slice_data;
  logic     take;
  logic     store;
  logic     pop;

  assign incoming = '{seq: move_seq_q, entry: move_entry};
  assign storage_empty = write_ptr_q == read_ptr_q;

  // An empty FIFO hands the beat of its write cycle straight to the slice
  assign slice_valid = move_valid || !storage_empty;
  assign slice_data = storage_empty ? incoming : storage_q[read_ptr_q[AddrWidth-1:0]];
  assign take = slice_valid && slice_ready;
  assign store = move_valid && !(storage_empty && slice_ready);
  assign pop = take && !storage_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      reserved_q  <= '0;
    end else begin
      if (store) begin
        write_ptr_q <= write_ptr_q + pointer_t'(1);
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + pointer_t'(1);
      end
      reserved_q <= reserved_q + pointer_t'(grant) - pointer_t'(take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) begin
      storage_q[write_ptr_q[AddrWidth-1:0]] <= incoming;
    end
  end

  // The count holds every beat granted and not yet read, as it stands at the start of the cycle. It
  // never passes Depth, a power of two, so its top bit alone tells a full FIFO.
  assign space = !reserved_q[PointerWidth-1];

  // Port slice
  slot_t port_slot;

  aq_skid #(
      .WIDTH($bits(slot_t))
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (slice_valid),
      .in_ready_o (slice_ready),
      .in_data_i  (slice_data),
      .out_valid_o(dec_tvalid_o),
      .out_ready_i(dec_tready_i),
      .out_data_o (port_slot)
  );

  decoder_beat_t port_beat;

  always_comb begin
    port_beat           = '0;
    port_beat.seq       = port_slot.seq;
    port_beat.halt      = port_slot.entry.halt;
    port_beat.causes    = port_slot.entry.causes;
    port_beat.shelved   = port_slot.entry.shelved;
    port_beat.herald    = port_slot.entry.herald;
    port_beat.adc_fault = port_slot.entry.adc_fault;
    port_beat.state     = port_slot.entry.state;
    port_beat.index     = port_slot.entry.index;
    port_beat.qubit     = port_slot.entry.qubit;
    port_beat.shot      = port_slot.entry.shot;
    port_beat.timestamp = port_slot.entry.timestamp;
  end

  assign dec_tdata_o = port_beat;

  // Status: [0] a beat on the port, [1] a beat in a queue, the FIFO or the spare. While the FIFO
  // has room a queue holds a beat exactly when the arbiter grants, and a full FIFO sets the bit
  // anyway, so the grant stands for the queues.
  logic unused_pending;

  assign status_o = {grant || (reserved_q != '0) || !slice_ready, dec_tvalid_o};
  assign unused_pending = stage_pending;

  // Fields the port does not carry
  logic unused_result;
  logic unused_cfg;

  always_comb begin
    unused_result = 1'b0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      unused_result ^= ^{result_i[q].i, result_i[q].q, result_i[q].tag.shot};
    end
  end

  if (NUM_QUBITS < MAX_QUBITS) begin : g_unused_cfg
    assign unused_cfg = ^{cfg_i.mask[MAX_QUBITS-1:NUM_QUBITS], cfg_i.herald[MAX_QUBITS-1:NUM_QUBITS]};
  end else begin : g_all_cfg
    assign unused_cfg = 1'b0;
  end

  // Stream rules at the port
  `AQ_ASSERT_HANDSHAKE(a_port, dec_tvalid_o, dec_tready_i, dec_tdata_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_port_valid_known, dec_tvalid_o, clk_i, rst_ni)
  `AQ_ASSERT(a_port_data_known, dec_tvalid_o |-> !$isunknown(dec_tdata_o), clk_i, rst_ni)

  // FIFO bounds
  `AQ_ASSERT(a_reserved_bound, reserved_q <= pointer_t'(Depth), clk_i, rst_ni)
  `AQ_ASSERT(a_store_has_room, store |-> pointer_t'(write_ptr_q - read_ptr_q) < pointer_t'(Depth),
             clk_i, rst_ni)
  `AQ_ASSERT(a_grant_has_space, grant |-> space, clk_i, rst_ni)
  `AQ_ASSERT(a_reserved_count,
             reserved_q == pointer_t'(write_ptr_q - read_ptr_q) + pointer_t'(move_valid), clk_i,
             rst_ni)
  `AQ_ASSERT(a_timestamp_base, result_base_q == now_i - TIME_WIDTH'(RESULT_LATENCY - 1), clk_i, rst_ni)

`ifdef AQ_ASSERTIONS_ON
  // No valid beat in reset or in the first cycle out of it
  logic out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  a_quiet_after_reset :
  assert property (@(posedge clk_i) !out_of_reset_q |-> !dec_tvalid_o)
  else $error("assertion a_quiet_after_reset failed");

  // Every beat written into the FIFO follows the last one by one plus the drops counted between
  // them, unless a load of the counter came in between. The counter is 0 after reset.
  seq_t last_written_q;
  seq_t drops_since_q;
  logic loaded_since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_written_q <= '1;
      drops_since_q  <= '0;
      loaded_since_q <= 1'b0;
    end else if (grant) begin
      last_written_q <= seq_base;
      drops_since_q  <= seq_t'(drop_count_q);
      loaded_since_q <= 1'b0;
    end else begin
      drops_since_q  <= drops_since_q + seq_t'(drop_count_q);
      loaded_since_q <= loaded_since_q || seq_load_i;
    end
  end

  `AQ_ASSERT(a_sequence_contiguous,
             grant && !loaded_since_q && !seq_load_i |->
                 seq_base == last_written_q + drops_since_q + seq_t'(1), clk_i, rst_ni)

  // Beats leave the port in the order they were written, each exactly once. A shadow list keeps
  // the number of every beat between its write and the port.
  localparam int unsigned ShadowDepth = 2 * Depth;
  localparam int unsigned ShadowWidth = $clog2(ShadowDepth);

  seq_t                   shadow_q         [ShadowDepth];
  logic [ShadowWidth-1:0] shadow_head_q;
  logic [ShadowWidth-1:0] shadow_tail_q;
  logic [  ShadowWidth:0] shadow_count_q;
  logic                   port_take;

  assign port_take = dec_tvalid_o && dec_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_head_q  <= '0;
      shadow_tail_q  <= '0;
      shadow_count_q <= '0;
    end else begin
      if (move_valid) begin
        shadow_tail_q <= shadow_tail_q + 1'b1;
      end
      if (port_take) begin
        shadow_head_q <= shadow_head_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + (ShadowWidth + 1)'(move_valid) -
          (ShadowWidth + 1)'(port_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_valid) begin
      shadow_q[shadow_tail_q] <= move_seq_q;
    end
  end

  `AQ_ASSERT(a_taken_in_order, port_take |-> shadow_count_q != '0 &&
             port_slot.seq == shadow_q[shadow_head_q], clk_i, rst_ni)
  `AQ_ASSERT(a_beats_accounted,
             32'(shadow_count_q) == 32'(pointer_t'(write_ptr_q - read_ptr_q)) + 32'(!slice_ready)
                 + 32'(dec_tvalid_o), clk_i, rst_ni)
`endif

  `AQ_COVER(c_fifo_full, !space, clk_i, rst_ni)
  `AQ_COVER(c_drop, |stage_drop, clk_i, rst_ni)
  `AQ_COVER(c_load_meets_write, seq_load_i && move_valid, clk_i, rst_ni)

endmodule
