// One-port RAM wrapper with a registered read port

module aq_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    WIDTH-1:0] wdata_i,
    output logic [    WIDTH-1:0] rdata_o
);

  localparam int unsigned Bits = DEPTH * WIDTH;

  if (Bits <= 4096) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end

  end else if (WIDTH <= 32 && DEPTH % 256 == 0) begin : g_ram256x32

    localparam int unsigned Banks = DEPTH / 256;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

    logic [Banks-1:0][31:0] bank_rdata;

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic bank_ce;
      if (Banks == 1) begin : g_whole
        assign bank_ce = req_i;
      end else begin : g_part
        assign bank_ce = req_i && (addr_i[AddrWidth-1:8] == b);
      end
      fakeram7_256x32 u_macro (
          .clk    (clk_i),
          .ce_in  (bank_ce),
          .we_in  (we_i),
          .addr_in(addr_i[7:0]),
          .wd_in  (32'(wdata_i)),
          .rd_out (bank_rdata[b])
      );
    end

    if (Banks == 1) begin : g_one_bank
      assign rdata_o = WIDTH'(bank_rdata[0]);
    end else begin : g_bank_read
      logic [BankWidth-1:0] bank_sel_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          bank_sel_q <= BankWidth'(addr_i >> 8);
        end
      end

      assign rdata_o = WIDTH'(bank_rdata[bank_sel_q]);
    end

  end else if (WIDTH <= 64 && DEPTH % 256 == 0) begin : g_ram256x64

    localparam int unsigned Banks = DEPTH / 256;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

    logic [Banks-1:0][63:0] bank_rdata;

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic bank_ce;
      if (Banks == 1) begin : g_whole
        assign bank_ce = req_i;
      end else begin : g_part
        assign bank_ce = req_i && (addr_i[AddrWidth-1:8] == b);
      end
      fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (bank_ce),
          .we_in  (we_i),
          .addr_in(addr_i[7:0]),
          .wd_in  (64'(wdata_i)),
          .rd_out (bank_rdata[b])
      );
    end

    if (Banks == 1) begin : g_one_bank
      assign rdata_o = WIDTH'(bank_rdata[0]);
    end else begin : g_bank_read
      logic [BankWidth-1:0] bank_sel_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          bank_sel_q <= BankWidth'(addr_i >> 8);
        end
      end

      assign rdata_o = WIDTH'(bank_rdata[bank_sel_q]);
    end

  end else if (WIDTH <= 256 && DEPTH % 256 == 0) begin : g_ram256x256

    localparam int unsigned Banks = DEPTH / 256;
    localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

    logic [Banks-1:0][255:0] bank_rdata;

    for (genvar b = 0; b < Banks; b++) begin : g_bank
      logic bank_ce;
      if (Banks == 1) begin : g_whole
        assign bank_ce = req_i;
      end else begin : g_part
        assign bank_ce = req_i && (addr_i[AddrWidth-1:8] == b);
      end
      fakeram7_256x256 u_macro (
          .clk    (clk_i),
          .ce_in  (bank_ce),
          .we_in  (we_i),
          .addr_in(addr_i[7:0]),
          .wd_in  (256'(wdata_i)),
          .rd_out (bank_rdata[b])
      );
    end

    if (Banks == 1) begin : g_one_bank
      assign rdata_o = WIDTH'(bank_rdata[0]);
    end else begin : g_bank_read
      logic [BankWidth-1:0] bank_sel_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          bank_sel_q <= BankWidth'(addr_i >> 8);
        end
      end

      assign rdata_o = WIDTH'(bank_rdata[bank_sel_q]);
    end

  end else begin : g_unsupported
    $error("aq_ram_1p: no macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
