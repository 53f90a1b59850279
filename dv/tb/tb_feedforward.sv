// Feedforward corrections: latency from the last source window to the drive port

module tb_feedforward
  import aq_pkg::*;
#(
    parameter int unsigned NumQubits = 16
) (
    input logic                 clk_i,
    input longint               cycle_i,
    input logic [NumQubits-1:0] valid_i
);

  // Latency search limit, well past the specification's limit
  localparam int unsigned SearchLimit = 64;

  // Port cycle of the last word of the last source window of each correction, per target qubit
  longint source_end[NumQubits][$];
  int errors = 0;
  int checked = 0;
  int latency_min = 1 << 30;
  int latency_max = -1;

  task automatic load(input string case_dir);
    string path;
    int fd;
    longint last;
    int qubit;
    path = {case_dir, "/ff_marks.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d %d\n", last, qubit) == 2) begin
      if (qubit >= int'(NumQubits)) $fatal(1, "%s: no qubit %0d in this build", path, qubit);
      source_end[qubit].push_back(last);
    end
    $fclose(fd);
  endtask

  function automatic void report();
    for (int q = 0; q < NumQubits; q++) begin
      if (source_end[q].size() != 0) begin
        errors++;
        $display("ERROR: feedforward: qubit %0d: %0d corrections never measured", q,
                 source_end[q].size());
      end
    end
    if (checked != 0)
      $display("feedforward: %0d corrections, latency at the ports %0d..%0d cycles", checked,
               latency_min, latency_max);
  endfunction

  // The first trigger of the target at least RESULT_LATENCY after the last source word is the
  // correction. It must come FEEDFORWARD_LATENCY after that word, within the limit
  always @(posedge clk_i) begin
    for (int q = 0; q < NumQubits; q++) begin
      if (source_end[q].size() != 0) begin
        longint latency;
        latency = cycle_i - source_end[q][0];
        if (valid_i[q] === 1'b1 && latency >= longint'(RESULT_LATENCY)) begin
          void'(source_end[q].pop_front());
          checked++;
          if (int'(latency) < latency_min) latency_min = int'(latency);
          if (int'(latency) > latency_max) latency_max = int'(latency);
          if (latency != longint'(FEEDFORWARD_LATENCY) || latency > longint'(FEEDBACK_LIMIT)) begin
            errors++;
            $display("ERROR: feedforward: qubit %0d: correction at cycle %0d, %0d cycles after the last source word, expected %0d (limit %0d)",
                     q, cycle_i, latency, FEEDFORWARD_LATENCY, FEEDBACK_LIMIT);
          end
        end else if (latency > longint'(SearchLimit)) begin
          errors++;
          $display("ERROR: feedforward: qubit %0d: no correction within %0d cycles of the source word at %0d",
                   q, SearchLimit, source_end[q][0]);
          void'(source_end[q].pop_front());
        end
      end
    end
  end

endmodule
