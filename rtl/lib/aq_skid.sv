// Register slice with a skid register for a valid/ready channel
//
// The output register drives the port, and a second register catches the one word that the
// sender may hand over while the port stalls. The sender's ready comes straight from a flop, so the
// port's ready reaches only the two valid flags and the load enable of the output register. A word
// passes in one cycle while the port takes every word, and the channel still moves one word per
// cycle under back-pressure.

`include "aq_assert.svh"

module aq_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    // verilator lint_off SYNCASYNCNET // the assertions' disable iff reads the asynchronous reset
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             take;
  logic             load;

  assign in_ready_o = !skid_valid_q;
  assign take = in_valid_i && !skid_valid_q;
  assign load = !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q  <= skid_valid_q || in_valid_i;
      skid_valid_q <= 1'b0;
    end else if (take) begin
      skid_valid_q <= 1'b1;
    end
  end

  // The skid register follows the sender while it is empty, so its enable never sees the port
  always_ff @(posedge clk_i) begin
    if (take) begin
      skid_data_q <= in_data_i;
    end
    if (load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // Handshakes on both sides
  `AQ_ASSERT_HANDSHAKE(a_in, in_valid_i, in_ready_o, in_data_i, clk_i, rst_ni)
  `AQ_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_valid_known, {in_valid_i, out_valid_o, in_ready_o}, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_ready_known, out_valid_o ? out_ready_i : 1'b0, clk_i, rst_ni)
  `AQ_ASSERT(a_skid_behind_out, skid_valid_q |-> out_valid_q, clk_i, rst_ni)
  `AQ_ASSERT(a_out_known, out_valid_o |-> !$isunknown(out_data_o), clk_i, rst_ni)

  // Words leave in order and none is lost: a taken word is on the port next cycle unless the
  // port stalls, and then it waits in the skid register
`ifdef AQ_ASSERTIONS_ON
  logic [WIDTH-1:0] taken_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      taken_q <= in_data_i;
    end
  end

  `AQ_ASSERT(a_taken_next, take && load |=> out_valid_o && out_data_o == taken_q, clk_i, rst_ni)
  `AQ_ASSERT(a_taken_skid, take && !load |=> skid_valid_q && skid_data_q == taken_q, clk_i, rst_ni)
  `AQ_ASSERT(a_skid_drains, skid_valid_q && out_ready_i |=> out_data_o == $past(skid_data_q),
             clk_i, rst_ni)
`endif

  `AQ_COVER(c_skid_used, take && !load, clk_i, rst_ni)
  `AQ_COVER(c_skid_drained_with_input, skid_valid_q && out_ready_i && in_valid_i, clk_i, rst_ni)

endmodule
