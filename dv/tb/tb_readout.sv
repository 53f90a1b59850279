// Readout channels: scripted ready and the depletion trigger checker

module tb_readout
  import aq_pkg::*;
#(
    parameter int unsigned NumQubits = 16,
    parameter int unsigned Depth = 1 << 17
) (
    input  logic                                     clk_i,
    input  longint                                   cycle_i,
    input  logic [NumQubits-1:0]                     valid_i,
    input  logic [NumQubits-1:0][PULSE_ID_WIDTH-1:0] pulse_i,
    output logic [NumQubits-1:0]                     ready_o,
    output int                                       errors_o,
    output int                                       seen_o,
    output int                                       dropped_o
);

  typedef struct {
    int pulse;
    int taken;
  } trigger_t;

  logic [NumQubits-1:0] stimulus[Depth];
  trigger_t expected[longint];
  int errors = 0;
  int seen = 0;
  int dropped = 0;
  bit loaded = 0;

  assign errors_o = errors;
  assign seen_o = seen;
  assign dropped_o = dropped;

  task automatic load(input string case_dir);
    string path;
    int fd;
    longint cycle;
    int qubit;
    trigger_t entry;
    for (int unsigned n = 0; n < Depth; n++) stimulus[n] = {NumQubits{1'b1}};
    path = {case_dir, "/readout.mem"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    $fclose(fd);
    $readmemh(path, stimulus);

    path = {case_dir, "/readout.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d %d %d %d\n", cycle, qubit, entry.pulse, entry.taken) == 4) begin
      expected[cycle*64+longint'(qubit)] = entry;
    end
    $fclose(fd);
    loaded = 1;
  endtask

  function automatic int missing();
    int count = 0;
    foreach (expected[key]) begin
      count++;
      if (count <= 20)
        $display("ERROR: readout: expected depletion trigger on qubit %0d at cycle %0d (pulse %0d) never came",
                 key % 64, key / 64, expected[key].pulse);
    end
    return count;
  endfunction

  always @(posedge clk_i) begin
    longint next;
    next = cycle_i + 1;
    ready_o <= {NumQubits{1'b1}};
    if (next >= 0 && next < longint'(Depth)) ready_o <= stimulus[next[$clog2(Depth)-1:0]];
  end

  // Triggers of the cycle that just ended, against the ready that was driven in it
  always @(posedge clk_i) begin
    if (loaded && cycle_i > -6) begin
      for (int q = 0; q < NumQubits; q++) begin
        if (valid_i[q] === 1'b1) begin
          longint key;
          key = cycle_i * 64 + longint'(q);
          seen++;
          if (ready_o[q] !== 1'b1) dropped++;
          if ($isunknown(pulse_i[q])) begin
            errors++;
            $display("ERROR: readout: qubit %0d at cycle %0d: unknown pulse", q, cycle_i);
          end
          if (!expected.exists(key)) begin
            errors++;
            $display("ERROR: readout: unexpected depletion trigger on qubit %0d at cycle %0d (pulse %0d)",
                     q, cycle_i, pulse_i[q]);
          end else begin
            if (int'(pulse_i[q]) != expected[key].pulse) begin
              errors++;
              $display("ERROR: readout: qubit %0d at cycle %0d: pulse %0d, expected %0d", q,
                       cycle_i, pulse_i[q], expected[key].pulse);
            end
            // The model's own view of the ready, so a stale stimulus file cannot pass unseen
            if (int'(ready_o[q]) != expected[key].taken) begin
              errors++;
              $display("ERROR: readout: qubit %0d at cycle %0d: ready %b, the model has %0d", q,
                       cycle_i, ready_o[q], expected[key].taken);
            end
            expected.delete(key);
          end
        end else if (valid_i[q] !== 1'b0) begin
          errors++;
          $display("ERROR: readout: readout_valid_o[%0d] unknown at cycle %0d", q, cycle_i);
        end
      end
    end
  end

endmodule
