// Syndrome feedforward: lookup tables over the feedback network's entries.
//
// Every enabled table forms its syndrome from the entries of its mask's sources in every cycle
// and reads its entry RAM there, so a lane's lookup only has to find out whether those entries
// belong to its shot and measure. A lookup that the lane presents in cycle A + 1 is compared
// against the entries in A + 1, decided over the table's mask in A + 2, picks the lane's code from
// the word in A + 3 and leaves as a drive request in A + 4. Its timeout or ADC mark follows in
// A + 7, after the port cycle. The host reaches a table's RAM only while the table is open, that
// is disabled and with no lookup of it in flight.

`include "aq_assert.svh"

module aq_feedforward
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                                            clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                                            rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  ff_table_cfg_t   [ FF_TABLES-1:0]                cfg_i,
    // feedback network table as it is
    input  logic            [NUM_QUBITS-1:0]                entry_valid_i,
    input  feedback_entry_t [NUM_QUBITS-1:0]                entry_i,
    // lookups of the lanes, the cycle after their act
    input  logic            [NUM_QUBITS-1:0]                req_valid_i,
    input  ff_req_t         [NUM_QUBITS-1:0]                req_i,
    input  logic            [NUM_QUBITS-1:0]                flush_i,
    input  pulse_id_t       [NUM_QUBITS-1:0]                identity_pulse_i,
    input  pulse_id_t       [NUM_QUBITS-1:0][FF_PULSES-1:0] ff_pulse_i,
    // trigger three cycles after the lookup, causes six cycles after it
    output logic            [NUM_QUBITS-1:0]                trig_valid_o,
    output drive_req_t      [NUM_QUBITS-1:0]                trig_o,
    output logic            [NUM_QUBITS-1:0]                timeout_o,
    output logic            [NUM_QUBITS-1:0]                adc_o,
    output logic            [NUM_QUBITS-1:0]                busy_o,
    // host access to a table's settings and RAM
    output logic            [ FF_TABLES-1:0]                open_o,
    input  logic            [ FF_TABLES-1:0]                host_req_i,
    input  logic                                            host_we_i,
    input  ff_syndrome_t                                    host_addr_i,
    input  ff_entry_t                                       host_wdata_i,
    output ff_entry_t       [ FF_TABLES-1:0]                host_rdata_o
);

  localparam int unsigned Sources = MAX_QUBITS;
  localparam int unsigned States = 2 ** $bits(qstate_e);
  localparam int unsigned CountWidth = $clog2(Sources + 1);
  // Stages from the trigger in A + 4 to the causes in A + PLAY_LATENCY + 1
  localparam int unsigned CauseStages = PLAY_LATENCY + 1 - LANE_ISSUE_DEPTH - FEEDFORWARD_DEPTH;
  // Lookup in A + 1 to its trigger in A + 4 and to its causes in A + 7
  localparam int unsigned TriggerDelay = FEEDFORWARD_DEPTH;
  localparam int unsigned CauseDelay = FEEDFORWARD_DEPTH + CauseStages;
  // Cycles from a mask setting to its source picks
  localparam int unsigned PickLag = 3;
  // Cycles after A + 1 through the port cycle A + PLAY_LATENCY in which a lookup keeps its table
  localparam int unsigned FlightStages = PLAY_LATENCY - LANE_ISSUE_DEPTH;

  `AQ_STATIC_ASSERT(g_qubits, NUM_QUBITS >= 1 && NUM_QUBITS <= Sources)
  `AQ_STATIC_ASSERT(g_depth, FEEDFORWARD_DEPTH == 3)
  `AQ_STATIC_ASSERT(g_cause_stages, CauseStages >= 1)
  `AQ_STATIC_ASSERT(g_entry, FF_ENTRY_WIDTH >= FF_CODE_WIDTH * NUM_QUBITS)
  `AQ_STATIC_ASSERT(g_pulses, FF_PULSES == 2 ** FF_CODE_WIDTH - 1)
  `AQ_STATIC_ASSERT(g_states, $bits(cfg_i[0].states) == States)

  // Entries of all 16 source IDs, those the build does not have stay empty
  logic            [Sources-1:0] source_valid;
  feedback_entry_t [Sources-1:0] source_entry;

  always_comb begin
    source_valid = '0;
    source_entry = '0;
    source_valid[NUM_QUBITS-1:0] = entry_valid_i;
    source_entry[NUM_QUBITS-1:0] = entry_i;
  end

  // Settings copies. Settings change only while their table is open, and never in a cycle in which
  // it is enabled, so a copy is settled whenever a lookup can use it.
  logic [FF_TABLES-1:0] enable_q;
  logic [FF_TABLES-1:0][Sources-1:0] mask_q;
  logic [FF_TABLES-1:0][States-1:0] states_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= '0;
    end else begin
      for (int t = 0; t < FF_TABLES; t++) begin
        enable_q[t] <= cfg_i[t].enable;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < FF_TABLES; t++) begin
      mask_q[t]   <= cfg_i[t].mask;
      states_q[t] <= cfg_i[t].states;
    end
  end

  // Source of each syndrome bit: bit j comes from the j-th set bit of the mask. We count the mask
  // bits below each source in one stage and pick the sources in the next, since the two together
  // would not fit into one cycle. The picks follow a mask write three cycles later, well before
  // the register bus can write the enable that lets a lookup use them.
  qubit_id_t [FF_TABLES-1:0][FF_SYNDROME_WIDTH-1:0] pick_q;
  logic [FF_TABLES-1:0][FF_SYNDROME_WIDTH-1:0] pick_valid_q;

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_pick
    logic [Sources-1:0][CountWidth-1:0] below;
    logic [Sources-1:0][CountWidth-1:0] below_q;
    qubit_id_t [FF_SYNDROME_WIDTH-1:0] pick;
    logic [FF_SYNDROME_WIDTH-1:0] pick_valid;

    for (genvar s = 0; s < Sources; s++) begin : g_below
      logic [Sources-1:0] lower;

      assign lower = mask_q[t] & ((Sources'(1) << s) - Sources'(1));
      assign below[s] = CountWidth'($countones(lower));
    end

    always_comb begin
      pick = '0;
      pick_valid = '0;
      for (int j = 0; j < FF_SYNDROME_WIDTH; j++) begin
        for (int s = 0; s < Sources; s++) begin
          if (mask_q[t][s] && below_q[s] == CountWidth'(j)) begin
            pick[j] |= qubit_id_t'(s);
            pick_valid[j] = 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      below_q <= below;
      pick_q[t] <= pick;
      pick_valid_q[t] <= pick_valid;
    end
  end

  // Syndromes from the entries in A + 1
  ff_syndrome_t [FF_TABLES-1:0] syndrome;
  ff_syndrome_t [FF_TABLES-1:0] syndrome_q;

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_syndrome
    logic [Sources-1:0] in_set;

    // An empty entry counts as 0, which keeps unwritten entries off the RAM address
    for (genvar s = 0; s < Sources; s++) begin : g_source
      assign in_set[s] = source_valid[s] && states_q[t][source_entry[s].state];
    end

    for (genvar j = 0; j < FF_SYNDROME_WIDTH; j++) begin : g_bit
      assign syndrome[t][j] = pick_valid_q[t][j] && in_set[pick_q[t][j]];
    end

    always_ff @(posedge clk_i) begin
      if (cfg_i[t].enable) begin
        syndrome_q[t] <= syndrome[t];
      end
    end
  end

  // Source checks of every lane in A + 1
  logic [NUM_QUBITS-1:0][Sources-1:0] match;
  logic [Sources-1:0] fault;

  for (genvar s = 0; s < Sources; s++) begin : g_fault
    assign fault[s] = source_valid[s] && source_entry[s].adc_fault;
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_match
    for (genvar s = 0; s < Sources; s++) begin : g_source
      assign match[q][s] = source_valid[s]
          && source_entry[s].shot == req_i[q].shot
          && source_entry[s].index == req_i[q].index[s]
          && req_i[q].index[s] != MEAS_INDEX_NONE;
    end
  end

  logic      [NUM_QUBITS-1:0]              check_valid_q;
  ff_table_t [NUM_QUBITS-1:0]              check_table_q;
  logic      [NUM_QUBITS-1:0][Sources-1:0] check_match_q;
  logic      [   Sources-1:0]              check_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= '0;
    end else begin
      check_valid_q <= req_valid_i & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (req_valid_i[q]) begin
        check_table_q[q] <= req_i[q].table_id;
        check_match_q[q] <= match[q];
      end
    end
    check_fault_q <= fault;
  end

  // Entry RAMs, read at the syndrome in A + 2 while enabled. A host request that meets a read is
  // dropped so the macro never sees two users, and the open rule keeps that from happening.
  logic      [FF_TABLES-1:0] host_go;
  ff_entry_t [FF_TABLES-1:0] word;

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_table
    logic         ram_req;
    logic         ram_we;
    ff_syndrome_t ram_addr;

    assign host_go[t] = host_req_i[t] && !enable_q[t];
    assign ram_req = enable_q[t] || host_go[t];
    assign ram_we = host_go[t] && host_we_i;
    assign ram_addr = host_go[t] ? host_addr_i : syndrome_q[t];

    aq_ram_1p #(
        .DEPTH(FF_TABLE_DEPTH),
        .WIDTH(FF_ENTRY_WIDTH)
    ) u_entries (
        .clk_i  (clk_i),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(host_wdata_i),
        .rdata_o(word[t])
    );
  end

  assign host_rdata_o = word;

  // Decision over the mask in A + 2
  logic [NUM_QUBITS-1:0] hit;
  logic [NUM_QUBITS-1:0] hit_fault;

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_decide
    logic [Sources-1:0] mask;

    assign mask = mask_q[check_table_q[q]];
    assign hit[q] = enable_q[check_table_q[q]] && &(check_match_q[q] | ~mask);
    assign hit_fault[q] = hit[q] && |(check_fault_q & mask);
  end

  logic      [NUM_QUBITS-1:0] select_valid_q;
  logic      [NUM_QUBITS-1:0] select_hit_q;
  logic      [NUM_QUBITS-1:0] select_fault_q;
  ff_table_t [NUM_QUBITS-1:0] select_table_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_valid_q <= '0;
    end else begin
      select_valid_q <= check_valid_q & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (check_valid_q[q]) begin
        select_hit_q[q]   <= hit[q];
        select_fault_q[q] <= hit_fault[q];
        select_table_q[q] <= check_table_q[q];
      end
    end
  end

  // Code and pulse in A + 3
  logic      [NUM_QUBITS-1:0][FF_CODE_WIDTH-1:0] code;
  pulse_id_t [NUM_QUBITS-1:0]                    pulse;

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_code
    logic [FF_TABLES-1:0][FF_CODE_WIDTH-1:0] table_code;

    for (genvar t = 0; t < FF_TABLES; t++) begin : g_table
      assign table_code[t] = word[t][FF_CODE_WIDTH*q+:FF_CODE_WIDTH];
    end

    assign code[q] = table_code[select_table_q[q]];

    always_comb begin
      unique case (code[q])
        2'd1: pulse[q] = ff_pulse_i[q][0];
        2'd2: pulse[q] = ff_pulse_i[q][1];
        2'd3: pulse[q] = ff_pulse_i[q][2];
        default: pulse[q] = identity_pulse_i[q];
      endcase
    end
  end

  logic      [NUM_QUBITS-1:0] out_valid_q;
  logic      [NUM_QUBITS-1:0] out_hit_q;
  logic      [NUM_QUBITS-1:0] out_fault_q;
  pulse_id_t [NUM_QUBITS-1:0] out_pulse_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      out_valid_q <= select_valid_q & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (select_valid_q[q]) begin
        out_hit_q[q]   <= select_hit_q[q];
        out_fault_q[q] <= select_fault_q[q];
        out_pulse_q[q] <= pulse[q];
      end
    end
  end

  // Trigger in A + 4, which a flush in this cycle still cancels
  assign trig_valid_o = out_valid_q & out_hit_q & ~flush_i;

  // Causes wait until the cycle after the port cycle, with the drive channel's fault report,
  // because a halt up to the port cycle cancels the lookup and must leave no cause behind
  logic [CauseStages-1:0][NUM_QUBITS-1:0] cause_valid_q;
  logic [CauseStages-1:0][NUM_QUBITS-1:0] cause_miss_q;
  logic [CauseStages-1:0][NUM_QUBITS-1:0] cause_fault_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_valid_q <= '0;
    end else begin
      cause_valid_q[0] <= out_valid_q & ~flush_i;
      for (int k = 1; k < CauseStages; k++) begin
        cause_valid_q[k] <= cause_valid_q[k-1] & ~flush_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cause_miss_q[0]  <= ~out_hit_q;
    cause_fault_q[0] <= out_fault_q;
    for (int k = 1; k < CauseStages; k++) begin
      cause_miss_q[k]  <= cause_miss_q[k-1];
      cause_fault_q[k] <= cause_fault_q[k-1];
    end
  end

  assign timeout_o = cause_valid_q[CauseStages-1] & cause_miss_q[CauseStages-1];
  assign adc_o = cause_valid_q[CauseStages-1] & cause_fault_q[CauseStages-1];

  always_comb begin
    busy_o = req_valid_i | check_valid_q | select_valid_q | out_valid_q;
    for (int k = 0; k < CauseStages; k++) begin
      busy_o |= cause_valid_q[k];
    end
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_trig
    assign trig_o[q].pulse = out_pulse_q[q];
    assign trig_o[q].phase_reset = 1'b0;
  end

  // Lookups in flight per table, from A + 1 through the port cycle, whether they hit, miss or were
  // cancelled
  logic [FF_TABLES-1:0] lookup;
  logic [FF_TABLES-1:0][FlightStages-1:0] flight_q;

  always_comb begin
    lookup = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (req_valid_i[q]) begin
        lookup[req_i[q].table_id] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      for (int t = 0; t < FF_TABLES; t++) begin
        flight_q[t] <= {flight_q[t][FlightStages-2:0], lookup[t]};
      end
    end
  end

  // A table is open when its enable is off in this and the last cycle, so its RAM makes no read in
  // this cycle, and no lookup of it is in flight. The host's request reaches the RAM two cycles
  // after the check, when the table still makes no read.
  for (genvar t = 0; t < FF_TABLES; t++) begin : g_open
    assign open_o[t] = !cfg_i[t].enable && !enable_q[t] && !lookup[t] && !(|flight_q[t]);
  end

  // Assertions
  `AQ_ASSERT_KNOWN(a_req_valid_known, req_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_flush_known, flush_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_host_req_known, host_req_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_answers_known, {trig_valid_o, timeout_o, adc_o, busy_o, open_o}, clk_i, rst_ni)

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_assert_table
    // The one RAM port never has two users
    `AQ_ASSERT(a_no_meeting, !(host_req_i[t] && enable_q[t]), clk_i, rst_ni)
    `AQ_ASSERT(a_host_checked, host_req_i[t] |-> $past(open_o[t], 2), clk_i, rst_ni)
    `AQ_ASSERT(a_host_known, host_req_i[t] |-> !$isunknown({host_we_i, host_addr_i}), clk_i, rst_ni)
    `AQ_ASSERT(a_settings_while_open,
               !$stable(cfg_i[t].mask) || !$stable(cfg_i[t].states) |-> $past(open_o[t]), clk_i,
               rst_ni)
    // Settings are written with the table disabled, and the source picks need PickLag cycles
    `AQ_ASSERT(a_states_settled, cfg_i[t].enable |-> $stable(cfg_i[t].states), clk_i, rst_ni)
    for (genvar k = 1; k <= PickLag; k++) begin : g_settled
      `AQ_ASSERT(a_mask_settled, cfg_i[t].enable |-> $past(cfg_i[t].mask, k) == cfg_i[t].mask,
                 clk_i, rst_ni)
    end
    `AQ_ASSERT(a_mask_limit, $countones(cfg_i[t].mask) <= FF_MAX_SOURCES, clk_i, rst_ni)
    `AQ_COVER(c_host_write, host_req_i[t] && host_we_i, clk_i, rst_ni)
    `AQ_COVER(c_host_read, host_req_i[t] && !host_we_i, clk_i, rst_ni)
    `AQ_COVER(c_open_after_disable, $fell(enable_q[t]) ##1 open_o[t], clk_i, rst_ni)
    `AQ_COVER(c_full_mask_read, enable_q[t] && $countones(mask_q[t]) == FF_MAX_SOURCES, clk_i,
              rst_ni)
  end

`ifdef AQ_ASSERTIONS_ON
  logic [NUM_QUBITS-1:0][CauseStages-1:0] cause_valid_for;

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      for (int k = 0; k < CauseStages; k++) begin
        cause_valid_for[q][k] = cause_valid_q[k][q];
      end
    end
  end
`endif

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_assert_lane
    `AQ_ASSERT(a_req_known, req_valid_i[q] |-> !$isunknown(req_i[q]), clk_i, rst_ni)
    // One answer per lookup, a trigger in A + 4 or a timeout in A + 7, unless a flush cancels it
    `AQ_ASSERT(a_one_answer,
               req_valid_i[q] ##0 !flush_i[q] [* CauseDelay] |=> timeout_o[q] != $past(
                   trig_valid_o[q], CauseStages
               ),
               clk_i, rst_ni)
    `AQ_ASSERT(a_trigger_cycle, trig_valid_o[q] |-> $past(req_valid_i[q], TriggerDelay), clk_i,
               rst_ni)
    `AQ_ASSERT(a_cause_cycle, timeout_o[q] || adc_o[q] |-> $past(req_valid_i[q], CauseDelay), clk_i,
               rst_ni)
    `AQ_ASSERT(a_adc_on_hit, adc_o[q] |-> $past(trig_valid_o[q], CauseStages), clk_i, rst_ni)
    `AQ_ASSERT(a_quiet_in_flush, flush_i[q] |-> !trig_valid_o[q], clk_i, rst_ni)
    `AQ_ASSERT(a_no_trigger_after_flush, flush_i[q] |=> !trig_valid_o[q] [* TriggerDelay], clk_i,
               rst_ni)
    `AQ_ASSERT(a_no_cause_after_flush, flush_i[q] |=> !(timeout_o[q] || adc_o[q]) [* CauseDelay],
               clk_i, rst_ni)
    // Busy from the lookup through its cause, as long as no flush has cancelled it
    `AQ_ASSERT(a_busy_at_lookup, req_valid_i[q] |-> busy_o[q], clk_i, rst_ni)
    for (genvar k = 1; k <= CauseDelay; k++) begin : g_busy
      `AQ_ASSERT(a_busy_in_flight, req_valid_i[q] ##0 !flush_i[q] [* k] |=> busy_o[q], clk_i,
                 rst_ni)
    end
    `AQ_ASSERT(a_trigger_known, trig_valid_o[q] |-> !$isunknown(trig_o[q]), clk_i, rst_ni)
    `AQ_COVER(c_hit, trig_valid_o[q], clk_i, rst_ni)
    `AQ_COVER(c_miss, timeout_o[q], clk_i, rst_ni)
    `AQ_COVER(c_adc, adc_o[q], clk_i, rst_ni)
    `AQ_COVER(c_disabled_miss, check_valid_q[q] && !enable_q[check_table_q[q]], clk_i, rst_ni)
    `AQ_COVER(c_cancelled, (check_valid_q[q] || select_valid_q[q] || out_valid_q[q]) && flush_i[q],
              clk_i, rst_ni)
    `AQ_COVER(c_cause_cancelled, |cause_valid_for[q] && flush_i[q], clk_i, rst_ni)
    for (genvar k = 0; k < 2 ** FF_CODE_WIDTH; k++) begin : g_code_cover
      `AQ_COVER(c_code, select_valid_q[q] && select_hit_q[q] && code[q] == FF_CODE_WIDTH'(k), clk_i,
                rst_ni)
    end
  end

endmodule
