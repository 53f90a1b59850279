// Kernel RAM macro for the proofs, whose read data is free because it reaches only the sums

module fakeram7_256x32 (
    input  logic          clk,
    input  logic          ce_in,
    input  logic          we_in,
    input  logic [   7:0] addr_in,
    input  logic [32-1:0] wd_in,
    output logic [32-1:0] rd_out
);
endmodule
