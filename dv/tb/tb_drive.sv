// Drive channels: scripted or random ready, and the trigger checker

module tb_drive
  import aq_pkg::*;
#(
    parameter int unsigned NumQubits = 16,
    parameter int unsigned Depth = 1 << 17
) (
    input  logic                                     clk_i,
    input  longint                                   cycle_i,
    input  logic [NumQubits-1:0]                     valid_i,
    input  logic [NumQubits-1:0][PULSE_ID_WIDTH-1:0] pulse_i,
    input  logic [NumQubits-1:0]                     phase_reset_i,
    output logic [NumQubits-1:0]                     ready_o,
    output logic                                     trig_o,
    output int                                       errors_o,
    output int                                       seen_o
);

  typedef struct {
    int pulse;
    int phase_reset;
    int conditional;
  } trigger_t;

  // Stimulus entry: trig_i, drive_ready_i[NumQubits-1:0]
  logic [NumQubits:0] stimulus[Depth];
  trigger_t expected[longint];
  int errors = 0;
  int seen = 0;
  bit loaded = 0;

  assign errors_o = errors;
  assign seen_o = seen;

  task automatic load(input string case_dir);
    string path;
    int fd;
    longint cycle;
    int qubit;
    trigger_t entry;
    for (int unsigned n = 0; n < Depth; n++) stimulus[n] = {1'b0, {NumQubits{1'b1}}};
    path = {case_dir, "/stim.mem"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    $fclose(fd);
    $readmemh(path, stimulus);

    path = {case_dir, "/drive.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d %d %d %d %d\n", cycle, qubit, entry.pulse, entry.phase_reset,
                   entry.conditional) == 5) begin
      expected[cycle * 64 + longint'(qubit)] = entry;
    end
    $fclose(fd);
    loaded = 1;
  endtask

  // Report every expected trigger that never came
  function automatic int missing();
    int count = 0;
    foreach (expected[key]) begin
      count++;
      if (count <= 20)
        $display("ERROR: drive: expected trigger on qubit %0d at cycle %0d (pulse %0d) never came",
                 key % 64, key / 64, expected[key].pulse);
    end
    return count;
  endfunction

  always @(posedge clk_i) begin
    longint next;
    next = cycle_i + 1;
    ready_o <= {NumQubits{1'b1}};
    trig_o <= 1'b0;
    if (next >= 0 && next < longint'(Depth)) {trig_o, ready_o} <= stimulus[next[$clog2(Depth)-1:0]];
  end

  // Triggers of the cycle that just ended
  always @(posedge clk_i) begin
    if (loaded && cycle_i > -6) begin
      for (int q = 0; q < NumQubits; q++) begin
        if (valid_i[q] === 1'b1) begin
          longint key;
          key = cycle_i * 64 + longint'(q);
          seen++;
          if ($isunknown({pulse_i[q], phase_reset_i[q]})) begin
            errors++;
            $display("ERROR: drive: qubit %0d at cycle %0d: unknown pulse or phase reset", q, cycle_i);
          end
          if (!expected.exists(key)) begin
            errors++;
            $display("ERROR: drive: unexpected trigger on qubit %0d at cycle %0d (pulse %0d)", q,
                     cycle_i, pulse_i[q]);
          end else begin
            if (int'(pulse_i[q]) != expected[key].pulse || int'(phase_reset_i[q]) != expected[key].phase_reset) begin
              errors++;
              $display("ERROR: drive: qubit %0d at cycle %0d: pulse %0d phase reset %0d, expected %0d %0d",
                       q, cycle_i, pulse_i[q], phase_reset_i[q], expected[key].pulse,
                       expected[key].phase_reset);
            end
            expected.delete(key);
          end
        end else if (valid_i[q] !== 1'b0) begin
          errors++;
          $display("ERROR: drive: drive_valid_o[%0d] unknown at cycle %0d", q, cycle_i);
        end
      end
    end
  end

endmodule
