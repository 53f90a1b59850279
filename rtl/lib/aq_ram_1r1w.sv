// Two-port RAM wrapper, one write and one registered read port

module aq_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    input  logic                 re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    WIDTH-1:0] rdata_o
);

  localparam int unsigned Bits = DEPTH * WIDTH;

  if (Bits <= 4096) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end else if (DEPTH == 128) begin : g_regfile128x64

    // Columns of 64-bit macros side by side, the last one padded
    localparam int unsigned Columns = (WIDTH + 63) / 64;

    logic [Columns*64-1:0] wdata_padded;
    logic [Columns*64-1:0] rdata_padded;

    assign wdata_padded = (Columns * 64)'(wdata_i);

    for (genvar c = 0; c < Columns; c++) begin : g_column
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_padded[c*64+:64]),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_padded[c*64+:64]),
          .wmask_in ({64{1'b1}})
      );
    end

    assign rdata_o = rdata_padded[WIDTH-1:0];

    if (Columns * 64 > WIDTH) begin : g_padding
      logic unused_padding;
      assign unused_padding = ^rdata_padded[Columns*64-1:WIDTH];
    end

  end else begin : g_unsupported
    $error("aq_ram_1r1w: no macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
