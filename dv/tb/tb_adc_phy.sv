// Converter model of one feedline, playing a trace file word by word

module tb_adc_phy
  import aq_pkg::*;
#(
    parameter int unsigned Feedline = 0,
    parameter int unsigned NumQubits = 16,
    parameter int unsigned Depth = 1 << 17
) (
    input  logic                                  clk_i,
    input  longint                                cycle_i,
    output logic [SAMPLES_PER_WORD*ADC_WIDTH-1:0] data_o,
    output logic                                  valid_o,
    output logic [SAMPLES_PER_WORD-1:0]           overrange_o,
    output logic [NumQubits-1:0]                  window_end_o
);

  // Entry: window end marks, valid, overrange[3:0], samples[47:0]
  localparam int unsigned WordWidth = SAMPLES_PER_WORD * ADC_WIDTH;
  localparam int unsigned EntryWidth = NumQubits + 1 + SAMPLES_PER_WORD + WordWidth;
  localparam logic [EntryWidth-1:0] Quiet = EntryWidth'(1) << (SAMPLES_PER_WORD + WordWidth);

  logic [EntryWidth-1:0] trace[Depth];

  task automatic load(input string case_dir);
    string path;
    int fd;
    for (int unsigned n = 0; n < Depth; n++) trace[n] = Quiet;
    path = $sformatf("%s/adc%0d.mem", case_dir, Feedline);
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    $fclose(fd);
    $readmemh(path, trace);
  endtask

  // Quiet from time 0, because a two-state simulator may start the outputs at random values
  initial {window_end_o, valid_o, overrange_o, data_o} = Quiet;

  // Words beyond the trace are quiet and valid
  always @(posedge clk_i) begin
    logic [EntryWidth-1:0] entry;
    longint next;
    next = cycle_i + 1;
    entry = Quiet;
    if (next >= 0 && next < longint'(Depth)) entry = trace[next[$clog2(Depth)-1:0]];
    {window_end_o, valid_o, overrange_o, data_o} <= entry;
  end

endmodule
