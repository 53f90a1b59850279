// Decoder port: sequence numbers, drops, beats sent once and the stream rules at the port

module fv_decoder_sequence
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 4
) (
    input logic                               clk_i,
    input decoder_cfg_t                       cfg_i,
    input time_t                              now_i,
    input logic             [NUM_QUBITS-1:0] result_valid_i,
    input result_t          [NUM_QUBITS-1:0] result_i,
    input cause_t           [NUM_QUBITS-1:0] causes_i,
    input logic             [NUM_QUBITS-1:0] halt_i,
    input decoder_pending_t [NUM_QUBITS-1:0] lane_window_i,
    input decoder_pending_t [NUM_QUBITS-1:0] herald_window_i,
    input logic                               seq_load_i,
    input logic             [DECODER_SEQ_WIDTH-1:0] seq_value_i,
    input logic                               tready_i
);

  localparam int unsigned SeqWidth = DECODER_SEQ_WIDTH;
  // beats between a FIFO write and the port: the FIFO, the spare and the port register
  localparam int unsigned ShadowDepth = DECODER_FIFO_DEPTH + 2;
  localparam int unsigned ShadowWidth = $clog2(ShadowDepth + 1);

  typedef logic [SeqWidth-1:0] seq_t;

  // Reset in the first cycle only
  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // Beat identities. Each qubit's shot input counts the beats that entered its queue, so the beats
  // of a qubit in flight carry consecutive numbers in their shot field. IdWidth bits tell them
  // apart, because a qubit has at most ShadowDepth + DECODER_QUEUE_DEPTH beats inside.
  localparam int unsigned IdWidth = $clog2(ShadowDepth + DECODER_QUEUE_DEPTH + 1);

  typedef logic [IdWidth-1:0] id_t;

  id_t   [NUM_QUBITS-1:0] entered_q;
  logic  [NUM_QUBITS-1:0] halt_entering;
  shot_t [NUM_QUBITS-1:0] shot;

  // A halt beat takes the shot of the cycle before it enters, so the count already includes a halt
  // beat that enters in the halt cycle itself. No result enters in that cycle.
  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      shot[q] = shot_t'(id_t'(entered_q[q] + id_t'(halt_entering[q])));
    end
  end

  // Unit under proof
  logic                             tvalid;
  logic [DECODER_DATA_WIDTH-1:0]    tdata;
  logic [DECODER_SEQ_WIDTH-1:0]     seq;
  logic [$clog2(NUM_QUBITS+1)-1:0]  drops_counted;
  logic [1:0]                       status;
  decoder_beat_t                    beat;

  aq_decoder_port #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_port (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .now_i          (now_i),
      .result_valid_i (result_valid_i),
      .result_i       (result_i),
      .shot_i         (shot),
      .causes_i       (causes_i),
      .halt_i         (halt_i),
      .lane_window_i  (lane_window_i),
      .herald_window_i(herald_window_i),
      .seq_load_i     (seq_load_i),
      .seq_value_i    (seq_value_i),
      .seq_o          (seq),
      .drop_count_o   (drops_counted),
      .status_o       (status),
      .dec_tvalid_o   (tvalid),
      .dec_tready_i   (tready_i),
      .dec_tdata_o    (tdata)
  );

  assign beat = decoder_beat_t'(tdata);

  // Input rule: the flush keeps results away from the engines in the halt cycle and the next
  logic [NUM_QUBITS-1:0] halt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_q <= '0;
    end else begin
      halt_q <= halt_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        assume (!(result_valid_i[q] && (halt_i[q] || halt_q[q])));
      end
    end
  end

  // Beats offered: results that the settings pass in their cycle, and in the cycle after a halt
  // a beat for the oldest outstanding window, a herald only with its herald bit
  logic             [NUM_QUBITS-1:0] offer;
  logic             [NUM_QUBITS-1:0] offer_halt;
  decoder_pending_t [NUM_QUBITS-1:0] lane_window_q;
  decoder_pending_t [NUM_QUBITS-1:0] herald_window_q;

  always_ff @(posedge clk_i) begin
    lane_window_q   <= lane_window_i;
    herald_window_q <= herald_window_i;
  end

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      offer_halt[q] = cfg_i.enable && cfg_i.mask[q] && halt_q[q]
          && (lane_window_q[q].valid || (herald_window_q[q].valid && cfg_i.herald[q]));
      offer[q] = offer_halt[q] || (cfg_i.enable && cfg_i.mask[q] && result_valid_i[q]
          && (!result_i[q].tag.herald || cfg_i.herald[q]));
    end
  end

  // A beat that meets a full queue is dropped, and a drop in t is counted in t + 2
  logic [NUM_QUBITS-1:0] dropped;
  logic [NUM_QUBITS-1:0] dropped_q;
  logic [NUM_QUBITS-1:0] dropped_2q;
  logic [$clog2(NUM_QUBITS+1)-1:0] drops_due;

  assign dropped = u_port.u_stage.drop_d;
  assign halt_entering = offer_halt & ~dropped;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entered_q  <= '0;
      dropped_q  <= '0;
      dropped_2q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        entered_q[q] <= entered_q[q] + id_t'(offer[q] && !dropped[q]);
      end
      dropped_q  <= dropped;
      dropped_2q <= dropped_q;
    end
  end

  always_comb begin
    drops_due = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      drops_due += $bits(drops_due)'(dropped_2q[q]);
    end
  end

  // Sequence model. In every cycle the counter's number goes to a beat written into the FIFO,
  // then one number to each drop counted. A load replaces the number before the write takes it.
  logic write;
  logic take;
  logic carry_loaded_q;
  seq_t carry_q;
  seq_t number_q;
  logic now_loaded;
  seq_t now_value;
  seq_t now_number;

  assign write = u_port.grant;
  assign take = tvalid && tready_i;
  assign now_loaded = seq_load_i || carry_loaded_q;
  assign now_value = seq_load_i ? seq_value_i : carry_q;
  assign now_number = seq_load_i ? seq_value_i : number_q;

  // A write takes the drops counted since the previous write as its gap, or after a load (or
  // reset) the loaded number plus the drops since the load
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      carry_loaded_q <= 1'b1;
      carry_q        <= '0;
      number_q       <= '0;
    end else begin
      carry_loaded_q <= now_loaded && !write;
      carry_q        <= (write ? '0 : now_value) + seq_t'(drops_due);
      number_q       <= now_number + seq_t'(write) + seq_t'(drops_due);
    end
  end

  // Shadow of the beats from the FIFO write to the port. After a load the gap holds the number
  // itself.
  typedef struct packed {
    logic loaded;
    seq_t gap;
    seq_t number;
  } shadow_t;

  shadow_t                   shadow_q   [ShadowDepth];
  logic    [ShadowWidth-1:0] shadow_count_q;
  shadow_t                   shadow_head;

  assign shadow_head = shadow_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_count_q <= '0;
    end else begin
      shadow_count_q <= shadow_count_q + ShadowWidth'(write) - ShadowWidth'(take);
    end
    for (int i = 0; i < ShadowDepth; i++) begin
      if (take) begin
        shadow_q[i] <= i + 1 < ShadowDepth ? shadow_q[i+1] : shadow_q[i];
      end
      if (write && ShadowWidth'(i) == shadow_count_q - ShadowWidth'(take)) begin
        shadow_q[i] <= '{loaded: now_loaded, gap: now_value, number: now_number};
      end
    end
  end

  // Port side: the identity each qubit's next beat must carry, and the last number taken
  id_t [NUM_QUBITS-1:0] next_taken_q;
  seq_t                 last_seq_q;
  id_t                  beat_id;

  assign beat_id = id_t'(beat.shot);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_taken_q <= '0;
      last_seq_q   <= '0;
    end else if (take) begin
      next_taken_q[beat.qubit] <= beat_id + 1'b1;
      last_seq_q <= beat.seq;
    end
  end

  // Beats each qubit's queue has handed to the arbiter, so a full queue is the harness's own count
  logic [NUM_QUBITS-1:0] moved;
  id_t  [NUM_QUBITS-1:0] moved_q;

  assign moved = u_port.u_stage.grant;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      moved_q <= '0;
    end else begin
      for (int q = 0; q < NUM_QUBITS; q++) begin
        moved_q[q] <= moved_q[q] + id_t'(moved[q]);
      end
    end
  end

  // Beats inside the unit, the one on the port included
  logic [IdWidth+NUM_QUBITS-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      in_flight += $bits(in_flight)'(id_t'(entered_q[q] - next_taken_q[q]));
    end
  end

  // A beat that enters an empty unit alone is on the port DECODER_LATENCY cycles later
  logic      [DECODER_LATENCY-1:0] lone_q;
  qubit_id_t [DECODER_LATENCY-1:0] lone_qubit_q;
  id_t       [DECODER_LATENCY-1:0] lone_id_q;
  logic                            lone;
  qubit_id_t                       lone_qubit;

  always_comb begin
    lone_qubit = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (offer[q] && !dropped[q]) begin
        lone_qubit = qubit_id_t'(q);
      end
    end
  end

  assign lone = $countones(offer & ~dropped) == 1 && in_flight == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lone_q <= '0;
    end else begin
      lone_q <= {lone_q[DECODER_LATENCY-2:0], lone};
    end
    lone_qubit_q <= {lone_qubit_q[DECODER_LATENCY-2:0], lone_qubit};
    lone_id_q <= {lone_id_q[DECODER_LATENCY-2:0], entered_q[lone_qubit]};
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      a_drops_counted : assert (drops_counted == drops_due);
      a_offer_dropped : assert ((dropped & ~offer) == '0);
      if (lone_q[DECODER_LATENCY-1]) begin
        a_latency : assert (tvalid && beat.qubit == lone_qubit_q[DECODER_LATENCY-1]
            && beat.shot == shot_t'(lone_id_q[DECODER_LATENCY-1]));
      end
    end
    if (rst_ni && take) begin
      a_qubit : assert (32'(beat.qubit) < NUM_QUBITS);
      // every beat that entered a queue leaves once, in its qubit's order
      a_once : assert (beat.shot == shot_t'(next_taken_q[beat.qubit]));
      // each number follows the one before by one plus the drops counted between their writes
      a_taken_written : assert (shadow_count_q != '0);
      if (!shadow_head.loaded) begin
        a_seq_step : assert (beat.seq == last_seq_q + seq_t'(1) + shadow_head.gap);
      end else begin
        a_seq_load : assert (beat.seq == shadow_head.gap);
      end
    end
  end

  // A beat is dropped only at a full queue that the arbiter does not serve in the same cycle
  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_drop
    always_comb begin
      if (rst_ni && dropped[q]) begin
        a_drop_full : assert (id_t'(entered_q[q] - moved_q[q]) == id_t'(DECODER_QUEUE_DEPTH)
            && !moved[q]);
      end
    end
  end

  // Stream rules at the port
  logic out_of_reset_q = 1'b0;
  logic settled_q = 1'b0;

  always_ff @(posedge clk_i) begin
    out_of_reset_q <= rst_ni;
    settled_q <= out_of_reset_q;
  end

  a_reset_quiet : assert property (@(posedge clk_i) settled_q || !tvalid);
  a_valid_held : assert property (@(posedge clk_i) disable iff (!settled_q)
      !$past(tvalid && !tready_i) || tvalid);
  a_data_held : assert property (@(posedge clk_i) disable iff (!settled_q)
      !$past(tvalid && !tready_i) || tdata == $past(tdata));

  // Covers: a lone halt beat at the port, a number after drops, a halt beat, a loaded number, a load
  // that meets a write and counted drops, and a full FIFO holding the queues
  logic load_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_seen_q <= 1'b0;
    end else if (seq_load_i) begin
      load_seen_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_latency : cover (lone_q[DECODER_LATENCY-1] && beat.halt);
      c_gap : cover (take && !shadow_head.loaded && shadow_head.gap != '0);
      c_gap_two : cover (take && !shadow_head.loaded && shadow_head.gap >= seq_t'(2));
      c_halt_beat : cover (take && beat.halt);
      c_load : cover (take && shadow_head.loaded && load_seen_q && last_seq_q != '0);
      c_load_meets_drops : cover (seq_load_i && write && drops_due != '0);
      c_fifo_full : cover (!u_port.space && |u_port.u_stage.nonempty && tvalid && !tready_i);
    end
  end

`ifndef FV_NO_HELPERS
  // Helper invariants for induction. The unit holds, from the port back to the move register, the
  // beats of the shadow with the shadow's numbers, the beats of each qubit carry consecutive
  // identities from the port through its queue, and the counter and drops match the model.
  localparam int unsigned SlotWidth = DECODER_DATA_WIDTH - 7;

  function automatic decoder_beat_t slot_beat(input logic [SlotWidth-1:0] slot);
    return decoder_beat_t'({slot[SlotWidth-1-:SeqWidth], 7'b0, slot[SlotWidth-SeqWidth-1:0]});
  endfunction

  localparam int unsigned AddrWidth = $clog2(DECODER_FIFO_DEPTH);

  logic                          port_valid;
  logic                          spare_valid;
  logic                          move_valid;
  logic [AddrWidth:0]            stored;
  logic [ShadowWidth-1:0]        held;
  decoder_beat_t                 held_beat   [ShadowDepth];
  logic [AddrWidth-1:0]          held_slot   [ShadowDepth];
  id_t  [NUM_QUBITS-1:0]         ahead       [ShadowDepth + 1];

  assign port_valid = u_port.u_slice.out_valid_q;
  assign spare_valid = u_port.u_slice.skid_valid_q;
  assign move_valid = u_port.move_valid;
  assign stored = u_port.write_ptr_q - u_port.read_ptr_q;
  assign held = ShadowWidth'(port_valid) + ShadowWidth'(spare_valid) + ShadowWidth'(stored)
      + ShadowWidth'(move_valid);

  always_comb begin
    for (int p = 0; p < ShadowDepth; p++) begin
      held_slot[p] = AddrWidth'(u_port.read_ptr_q) + AddrWidth'(p - int'(port_valid)
          - int'(spare_valid));
      if (p < int'(port_valid)) begin
        held_beat[p] = slot_beat(u_port.u_slice.out_data_q);
      end else if (p < int'(port_valid) + int'(spare_valid)) begin
        held_beat[p] = slot_beat(u_port.u_slice.skid_data_q);
      end else if (p < int'(port_valid) + int'(spare_valid) + int'(stored)) begin
        held_beat[p] = slot_beat(u_port.storage_q[held_slot[p]]);
      end else begin
        held_beat[p] = slot_beat({u_port.move_seq_q, u_port.move_entry});
      end
    end
    // identities that each qubit's beats ahead of a position take
    ahead[0] = next_taken_q;
    for (int p = 0; p < ShadowDepth; p++) begin
      ahead[p+1] = ahead[p];
      if (ShadowWidth'(p) < held && 32'(held_beat[p].qubit) < NUM_QUBITS) begin
        ahead[p+1][held_beat[p].qubit] = ahead[p][held_beat[p].qubit] + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      h_counter : assert (seq == number_q);
      h_status : assert (status == {in_flight > $bits(in_flight)'(tvalid), tvalid});
      h_drops : assert (u_port.u_stage.drop_o == dropped_q);
      h_drop_count : assert (u_port.drop_count_q == drops_due);
      h_spare : assert (!spare_valid || port_valid);
      h_stored : assert (stored <= (AddrWidth + 1)'(DECODER_FIFO_DEPTH));
      h_reserved : assert (u_port.reserved_q == stored + (AddrWidth + 1)'(move_valid));
      h_held : assert (held == shadow_count_q);
      h_shadow_bound : assert (shadow_count_q <= ShadowWidth'(ShadowDepth));
      h_port_reset : assert (settled_q || !port_valid);

      // a lone beat on its way to the port
      for (int i = 0; i < DECODER_LATENCY; i++) begin
        if (lone_q[i]) begin
          assert (lone_id_q[i] == next_taken_q[lone_qubit_q[i]]);
          assert (32'(lone_qubit_q[i]) < NUM_QUBITS);
        end
      end
      if (lone_q[0]) begin
        h_lone_queued : assert (in_flight == 1 && shadow_count_q == '0);
      end
      if (lone_q[1]) begin
        h_lone_moved : assert (shadow_count_q == 1 && move_valid && !port_valid);
      end

      // numbers of the shadow, and how the model carries them
      if (!carry_loaded_q) begin
        h_carry : assert (number_q == (shadow_count_q == '0 ? last_seq_q
            : shadow_q[shadow_count_q - 1'b1].number) + seq_t'(1) + carry_q);
      end else begin
        h_carry_loaded : assert (number_q == carry_q);
      end
    end
  end

  for (genvar p = 0; p < ShadowDepth; p++) begin : g_position
    always_comb begin
      if (rst_ni && ShadowWidth'(p) < shadow_count_q) begin
        h_number : assert (held_beat[p].seq == shadow_q[p].number);
        h_held_qubit : assert (32'(held_beat[p].qubit) < NUM_QUBITS);
        h_held_id : assert (held_beat[p].shot == shot_t'(ahead[p][held_beat[p].qubit]));
        if (shadow_q[p].loaded) begin
          h_loaded : assert (shadow_q[p].number == shadow_q[p].gap);
        end else if (p == 0) begin
          h_step_first : assert (shadow_q[p].number == last_seq_q + seq_t'(1) + shadow_q[p].gap);
        end else begin
          h_step : assert (shadow_q[p].number
              == shadow_q[p == 0 ? 0 : p-1].number + seq_t'(1) + shadow_q[p].gap);
        end
      end
    end
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_helper
    logic [1:0] queued;
    logic       first_slot;

    assign queued = u_port.u_stage.g_queue[q].count_q;
    assign first_slot = u_port.u_stage.g_queue[q].read_sel_q;

    always_comb begin
      if (rst_ni) begin
        h_queue_bound : assert (queued <= 2'd2);
        if (lone_q[0]) begin
          h_lone_queue : assert (queued == (lone_qubit_q[0] == qubit_id_t'(q) ? 2'd1 : 2'd0));
        end
        h_queue_write : assert (u_port.u_stage.g_queue[q].write_sel_q
            == (first_slot ^ queued[0]));
        h_entered : assert (entered_q[q] == ahead[ShadowDepth][q] + id_t'(queued));
        h_moved : assert (moved_q[q] == ahead[ShadowDepth][q]);
        if (queued != '0) begin
          h_queue_first : assert (u_port.u_stage.g_queue[q].slot_q[first_slot].qubit
              == qubit_id_t'(q));
          h_queue_first_id : assert (u_port.u_stage.g_queue[q].slot_q[first_slot].shot
              == shot_t'(ahead[ShadowDepth][q]));
        end
        if (queued == 2'd2) begin
          h_queue_second : assert (u_port.u_stage.g_queue[q].slot_q[!first_slot].qubit
              == qubit_id_t'(q));
          h_queue_second_id : assert (u_port.u_stage.g_queue[q].slot_q[!first_slot].shot
              == shot_t'(id_t'(ahead[ShadowDepth][q] + 1'b1)));
        end
        h_halt : assert (u_port.g_qubit[q].halt_q == halt_q[q]);
        if (halt_q[q]) begin
          h_halt_lane : assert (u_port.g_qubit[q].lane_q == lane_window_q[q]);
          h_halt_herald : assert (u_port.g_qubit[q].herald_q == herald_window_q[q]);
          h_halt_shot : assert (u_port.g_qubit[q].halt_shot_q == shot_t'(entered_q[q]));
        end
      end
    end
  end
`endif

endmodule
