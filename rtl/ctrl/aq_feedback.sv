// Feedback network: result broadcast and per-lane capture of the latest result of any qubit.
//
// Every discriminator result travels through FEEDBACK_DEPTH register stages, which give the router room
// to spread it to all lanes, and arrives in the last stage. There it goes to its own reset engine, and a
// non-herald result also replaces its source's entry in the table, with the source lane's whole
// shot number in place of the 4-bit tag. Each lane can compare one source entry against the shot
// and index it expects per cycle, and gets a registered hit, state and ADC fault. The table itself
// is also offered as it is, for the feedforward lookups. A source's entry is emptied by a flush
// of its group and when its lane takes a shot strobe or stops.

`include "aq_assert.svh"

module aq_feedback
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input  logic                             clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic            [NUM_QUBITS-1:0] result_valid_i,
    input  result_t         [NUM_QUBITS-1:0] result_i,
    input  logic            [NUM_QUBITS-1:0] flush_i,
    // source lane takes a shot strobe or stops, the entry is empty from the next cycle
    input  logic            [NUM_QUBITS-1:0] clear_i,
    // current shot number of each source's lane
    input  shot_t           [NUM_QUBITS-1:0] shot_i,
    // a result arrives FEEDBACK_DEPTH cycles after result_valid_i
    output logic            [NUM_QUBITS-1:0] own_valid_o,
    output result_t         [NUM_QUBITS-1:0] own_result_o,
    // capture port per lane: a request in cycle c sees arrivals up to c-1, answer in c+1
    input  logic            [NUM_QUBITS-1:0] capture_valid_i,
    input  capture_req_t    [NUM_QUBITS-1:0] capture_i,
    output logic            [NUM_QUBITS-1:0] capture_rsp_valid_o,
    output capture_rsp_t    [NUM_QUBITS-1:0] capture_rsp_o,
    // result table as it is
    output logic            [NUM_QUBITS-1:0] entry_valid_o,
    output feedback_entry_t [NUM_QUBITS-1:0] entry_o
);

  localparam int unsigned LastStage = FEEDBACK_DEPTH - 1;
  localparam int unsigned TableSize = 2 ** QUBIT_ID_WIDTH;

  `AQ_STATIC_ASSERT(g_depth, FEEDBACK_DEPTH >= 2)
  `AQ_STATIC_ASSERT(g_qubits, NUM_QUBITS >= 1 && NUM_QUBITS <= TableSize)

  // Broadcast stages
  logic    [FEEDBACK_DEPTH-1:0][NUM_QUBITS-1:0] stage_valid_q;
  result_t [FEEDBACK_DEPTH-1:0][NUM_QUBITS-1:0] stage_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q[0] <= result_valid_i & ~flush_i;
      for (int s = 1; s < FEEDBACK_DEPTH; s++) begin
        stage_valid_q[s] <= stage_valid_q[s-1] & ~flush_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (result_valid_i[q]) begin
        stage_result_q[0][q] <= result_i[q];
      end
      for (int s = 1; s < FEEDBACK_DEPTH; s++) begin
        if (stage_valid_q[s-1][q]) begin
          stage_result_q[s][q] <= stage_result_q[s-1][q];
        end
      end
    end
  end

  // Arrival
  logic [NUM_QUBITS-1:0] arrive;
  logic [NUM_QUBITS-1:0] table_write;

  assign arrive = stage_valid_q[LastStage] & ~flush_i;
  assign own_valid_o = arrive;
  assign own_result_o = stage_result_q[LastStage];

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_write
    assign table_write[q] = arrive[q] && !stage_result_q[LastStage][q].tag.herald;
  end

  // Shot numbers of the source lanes, one cycle old
  // A lane keeps its shot while a result of its own is in the stages, so in every arrival cycle
  // the copy equals the live number. The copy gives the wires from the lanes a cycle of their own.
  shot_t [NUM_QUBITS-1:0] shot_q;

  always_ff @(posedge clk_i) begin
    shot_q <= shot_i;
  end

  // Result table
  logic            [NUM_QUBITS-1:0] entry_valid_q;
  feedback_entry_t [NUM_QUBITS-1:0] entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= (entry_valid_q | table_write) & ~flush_i & ~clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (table_write[q]) begin
        entry_q[q].state     <= stage_result_q[LastStage][q].state;
        entry_q[q].adc_fault <= stage_result_q[LastStage][q].adc_fault;
        entry_q[q].shot      <= shot_q[q];
        entry_q[q].index     <= stage_result_q[LastStage][q].tag.index;
      end
    end
  end

  assign entry_valid_o = entry_valid_q;
  assign entry_o = entry_q;

  // Sources beyond NUM_QUBITS read as empty so that every 4-bit source ID is a legal index
  logic            [TableSize-1:0] read_valid;
  feedback_entry_t [TableSize-1:0] read_entry;

  always_comb begin
    read_valid = '0;
    read_entry = '0;
    read_valid[NUM_QUBITS-1:0] = entry_valid_q;
    read_entry[NUM_QUBITS-1:0] = entry_q;
  end

  // Capture ports
  logic         [NUM_QUBITS-1:0] capture_hit;
  capture_rsp_t [NUM_QUBITS-1:0] capture_rsp_d;

  for (genvar l = 0; l < NUM_QUBITS; l++) begin : g_capture
    feedback_entry_t selected;

    assign selected = read_entry[capture_i[l].source];
    assign capture_hit[l] = read_valid[capture_i[l].source]
        && selected.shot == capture_i[l].shot
        && selected.index == capture_i[l].index
        && capture_i[l].index != MEAS_INDEX_NONE;
    assign capture_rsp_d[l].hit = capture_hit[l];
    assign capture_rsp_d[l].state = capture_hit[l] ? selected.state : STATE_GROUND;
    assign capture_rsp_d[l].adc_fault = capture_hit[l] && selected.adc_fault;
  end

  // A halted lane gets no answer for a request made in its flush cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_rsp_valid_o <= '0;
    end else begin
      capture_rsp_valid_o <= capture_valid_i & ~flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < NUM_QUBITS; l++) begin
      if (capture_valid_i[l]) begin
        capture_rsp_o[l] <= capture_rsp_d[l];
      end
    end
  end

  // Assertions
`ifdef AQ_ASSERTIONS_ON
  logic [NUM_QUBITS-1:0][FEEDBACK_DEPTH-1:0] stage_valid_for;

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      for (int s = 0; s < FEEDBACK_DEPTH; s++) begin
        stage_valid_for[q][s] = stage_valid_q[s][q];
      end
    end
  end
`endif

  `AQ_ASSERT_KNOWN(a_own_valid_known, own_valid_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_rsp_valid_known, capture_rsp_valid_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_result_valid_known, result_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_capture_valid_known, capture_valid_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_clear_known, clear_i, clk_i, rst_ni)

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_assert
    `AQ_ASSERT(a_arrival_depth,
               result_valid_i[q] && !flush_i[q] ##1 !flush_i[q] [* FEEDBACK_DEPTH - 1]
               |=> own_valid_o[q] || flush_i[q],
               clk_i, rst_ni)
    `AQ_ASSERT(a_flush_clears_entry, flush_i[q] |=> !entry_valid_q[q], clk_i, rst_ni)
    `AQ_ASSERT(a_clear_clears_entry, clear_i[q] |=> !entry_valid_q[q], clk_i, rst_ni)
    // A lane takes a strobe or stops only once its own results are in, so a clear never meets
    // one in flight.
    `AQ_ASSERT(a_clear_drained, clear_i[q] |-> stage_valid_for[q] == '0 && !result_valid_i[q],
               clk_i, rst_ni)
    `AQ_ASSERT(a_arrival_known, own_valid_o[q] |-> !$isunknown(own_result_o[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_capture_known, capture_valid_i[q] |-> !$isunknown(capture_i[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_hit_in_range,
               capture_rsp_valid_o[q] && capture_rsp_o[q].hit |-> 32'($past(
                   capture_i[q].source
               )) < NUM_QUBITS,
               clk_i, rst_ni)
    `AQ_ASSERT(
        a_none_never_hits,
        capture_valid_i[q] && capture_i[q].index == MEAS_INDEX_NONE |=> !capture_rsp_o[q].hit,
        clk_i, rst_ni)
    `AQ_ASSERT(a_miss_is_ground,
               capture_rsp_valid_o[q] && !capture_rsp_o[q].hit
               |-> capture_rsp_o[q].state == STATE_GROUND && !capture_rsp_o[q].adc_fault,
               clk_i, rst_ni)
    // The table takes the shot number at arrival, which is right only if the lane keeps its shot
    // while a result of its own crosses the network.
    `AQ_ASSERT(a_shot_kept_in_flight, |stage_valid_for[q] |-> $stable(shot_i[q]), clk_i, rst_ni)
    `AQ_ASSERT(a_shot_copy_exact, table_write[q] |-> shot_q[q] == shot_i[q], clk_i, rst_ni)
    `AQ_COVER(c_hit, capture_rsp_valid_o[q] && capture_rsp_o[q].hit, clk_i, rst_ni)
    `AQ_COVER(c_fault_hit, capture_rsp_valid_o[q] && capture_rsp_o[q].adc_fault, clk_i, rst_ni)
    `AQ_COVER(c_miss, capture_rsp_valid_o[q] && !capture_rsp_o[q].hit, clk_i, rst_ni)
    `AQ_COVER(c_clear_valid, clear_i[q] && entry_valid_q[q], clk_i, rst_ni)
  end

endmodule
