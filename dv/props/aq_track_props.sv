// Top-level checks of centroid tracking, bound into aq_qcu beside aq_qcu_props

`include "aq_assert.svh"

module aq_track_props
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 16
) (
    input logic                                               clk_i,
    input logic                                               rst_n,
    input time_t                                              now,
    input logic          [NUM_QUBITS-1:0]                     shot_start,
    input logic          [NUM_QUBITS-1:0]                     reload,
    input coef_t         [NUM_QUBITS-1:0][NUM_BOUNDARIES-1:0] disc_a,
    input coef_t         [NUM_QUBITS-1:0][NUM_BOUNDARIES-1:0] disc_b,
    input coef_t         [NUM_QUBITS-1:0][NUM_BOUNDARIES-1:0] disc_c,
    input track_status_t [NUM_QUBITS-1:0]                     track_status,
    // read strobe of the shared boundary unit and the qubit it reads
    input logic                                               read,
    input qubit_id_t                                          read_qubit
);

`ifdef AQ_ASSERTIONS_ON

  localparam int unsigned PeriodWidth = $clog2(TRACK_PERIOD);

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_qubit
    logic read_own;
    logic [PeriodWidth:0] unread_q;

    assign read_own = read && read_qubit == qubit_id_t'(q);

    // Cycles in a row in which the qubit's tracking ran without a read. Any TRACK_PERIOD such
    // cycles hold the qubit's slot once, so the count never reaches TRACK_PERIOD.
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        unread_q <= '0;
      end else if (!track_status[q].running || read_own) begin
        unread_q <= '0;
      end else if (unread_q != '1) begin
        unread_q <= unread_q + 1'b1;
      end
    end

    `AQ_ASSERT(a_read_every_period, 32'(unread_q) < TRACK_PERIOD, clk_i, rst_n)
    `AQ_ASSERT(a_read_in_slot,
               read_own |-> track_status[q].running && 32'(now[PeriodWidth-1:0]) == q * TRACK_SLOT,
               clk_i, rst_n)

    // The discriminator's coefficients change only with an applied set, TRACK_APPLY_DELAY + 1
    // cycles after a shot start, or in the cycle after a reload. The history is kept in registers
    // of our own, because $past of a signal declared in a generate block read another iteration's
    // signal in Verilator.
    logic [3*NUM_BOUNDARIES*COEF_WIDTH-1:0] coef;
    logic [3*NUM_BOUNDARIES*COEF_WIDTH-1:0] coef_q;
    logic [            TRACK_APPLY_DELAY:0] start_q;
    logic                                   reload_q;
    logic                                   coef_change;
    logic                                   applied_cycle;

    assign coef = {disc_a[q], disc_b[q], disc_c[q]};

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        start_q  <= '0;
        reload_q <= 1'b0;
      end else begin
        start_q  <= {start_q[TRACK_APPLY_DELAY-1:0], shot_start[q]};
        reload_q <= reload[q];
      end
    end

    always_ff @(posedge clk_i) begin
      coef_q <= coef;
    end

    assign coef_change   = coef != coef_q;
    assign applied_cycle = start_q[TRACK_APPLY_DELAY];

    `AQ_ASSERT(a_coef_change_cycle, coef_change |-> applied_cycle || reload_q, clk_i, rst_n)

    `AQ_COVER(c_read, read_own, clk_i, rst_n)
    `AQ_COVER(c_set_applied, coef_change && applied_cycle && !reload_q, clk_i, rst_n)
  end

`endif

endmodule
