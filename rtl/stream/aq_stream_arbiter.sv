// Round-robin arbiter with a one-hot grant

`include "aq_assert.svh"

module aq_stream_arbiter #(
    parameter int unsigned WIDTH = 16
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [WIDTH-1:0] request_i,
    input  logic             ready_i,
    output logic [WIDTH-1:0] grant_o
);

  // Requests above the last grant win first
  logic [WIDTH-1:0] above_q;
  logic [WIDTH-1:0] masked;
  logic [WIDTH-1:0] winner;

  function automatic logic [WIDTH-1:0] lowest_set(input logic [WIDTH-1:0] bits);
    return bits & (~bits + WIDTH'(1));
  endfunction

  assign masked  = request_i & above_q;
  assign winner  = (|masked) ? lowest_set(masked) : lowest_set(request_i);
  assign grant_o = ready_i ? winner : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (|grant_o) begin
      above_q <= ~(grant_o | (grant_o - WIDTH'(1)));
    end
  end

  `AQ_ASSERT_ONEHOT0(a_grant_onehot, grant_o, clk_i, rst_ni)
  `AQ_ASSERT(a_grant_requested, (grant_o & ~request_i) == '0, clk_i, rst_ni)
  `AQ_ASSERT(a_grant_when_ready, ready_i && (|request_i) |-> (|grant_o), clk_i, rst_ni)

endmodule
