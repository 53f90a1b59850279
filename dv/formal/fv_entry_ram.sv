// Entry RAM macro for the feedforward proof, which keeps the word of one address only
//
// The address is free and fixed for the whole run, and a read of any other address returns free
// data. A property that holds for the word of the kept address then holds for every address.

module fakeram7_256x32 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [   7:0] addr_in,
    input  logic [32-1:0] wd_in,
    output logic [32-1:0] rd_out
);

  // A register without reset that only keeps its value starts free and stays constant
  logic [ 7:0] kept_addr_q;
  logic [31:0] kept_word_q;
  logic [31:0] other_word;

  always_ff @(posedge clk) begin
    kept_addr_q <= kept_addr_q;
    if (ce_in && we_in && addr_in == kept_addr_q) begin
      kept_word_q <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= (addr_in == kept_addr_q) ? kept_word_q : other_word;
    end
  end

endmodule
