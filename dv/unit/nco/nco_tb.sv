// Runs aq_nco over a list of frequency words and records every LO word for the spur check
module nco_tb;
  import aq_pkg::*;

  localparam int unsigned ResetCycles = 4;

  logic clk;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic [PHASE_WIDTH-1:0] freq = '0;
  logic [PHASE_WIDTH-1:0] phase = '0;
  lo_t [SAMPLES_PER_WORD-1:0] lo_cos;
  lo_t [SAMPLES_PER_WORD-1:0] lo_sin;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  aq_nco dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .start_i (start),
      .freq_i  (freq),
      .phase_i (phase),
      .lo_cos_o(lo_cos),
      .lo_sin_o(lo_sin)
  );

  // Capture schedule
  // Each driven cycle carries the run and word it restarts or continues. The label of cycle c is
  // pushed at the falling edge of cycle c + 1 and read out in cycle c + NCO_DEPTH, the cycle the
  // LO of that word is due. Run -1 marks cycles that are not captured.
  int drive_run = -1;
  int drive_word = 0;
  int label_run[NCO_DEPTH];
  int label_word[NCO_DEPTH];
  int capture_fd;
  int captured = 0;
  int unknown = 0;
  longint cycle = 0;
  longint max_cycles = 2_000_000;
  lo_t value;

  initial begin
    for (int i = 0; i < NCO_DEPTH; i++) begin
      label_run[i] = -1;
      label_word[i] = 0;
    end
  end

  // Labels move on, then the outputs of this cycle are read
  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = NCO_DEPTH - 1; i > 0; i--) begin
        label_run[i] = label_run[i-1];
        label_word[i] = label_word[i-1];
      end
      label_run[0] = drive_run;
      label_word[0] = drive_word;
      if (label_run[NCO_DEPTH-1] >= 0) begin
        if ($isunknown({lo_cos, lo_sin})) begin
          unknown++;
          $error("unknown LO output, run %0d word %0d", label_run[NCO_DEPTH-1],
                 label_word[NCO_DEPTH-1]);
        end
        $fwrite(capture_fd, "%0d %0d", label_run[NCO_DEPTH-1], label_word[NCO_DEPTH-1]);
        // Copy each sample out first, Verilator 5.052 prints an indexed packed element with its
        // neighbours
        for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
          value = lo_cos[k];
          $fwrite(capture_fd, " %0d", value);
        end
        for (int k = 0; k < SAMPLES_PER_WORD; k++) begin
          value = lo_sin[k];
          $fwrite(capture_fd, " %0d", value);
        end
        $fwrite(capture_fd, "\n");
        captured++;
      end
      cycle++;
    end
  end

  // Cycle watchdog
  initial begin
    longint edges;
    edges = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2_000_000;
    forever begin
      @(posedge clk);
      edges++;
      if (edges > max_cycles) $fatal(1, "cycle watchdog: %0d cycles", edges);
    end
  end

  // Stimulus
  // Inputs change just after the falling edge, once the label process has taken the previous ones.
  initial begin
    string vectors;
    string capture;
    int words_fd;
    int count;
    int cycles;
    int gap;
    int run;
    int settle;
    logic [PHASE_WIDTH-1:0] next_freq;
    logic [PHASE_WIDTH-1:0] next_phase;

    if (!$value$plusargs("settle=%d", settle)) settle = 1;
    if (settle < 1) settle = 1;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "missing +vectors=<file>");
    if (!$value$plusargs("capture=%s", capture)) $fatal(1, "missing +capture=<file>");
    words_fd = $fopen(vectors, "r");
    if (words_fd == 0) $fatal(1, "cannot read %s", vectors);
    capture_fd = $fopen(capture, "w");
    if (capture_fd == 0) $fatal(1, "cannot write %s", capture);

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    run = 0;
    while (!$feof(words_fd)) begin
      count = $fscanf(words_fd, "%d %h %h %d\n", cycles, next_freq, next_phase, gap);
      if (count != 4) break;

      // New words go on the inputs `settle` cycles before the restart (+settle, default 1) and
      // hold for the whole run. Back-to-back runs with the same words restart with no gap.
      if (next_freq != freq || next_phase != phase) begin
        @(negedge clk);
        #1;
        start = 1'b0;
        freq = next_freq;
        phase = next_phase;
        drive_run = -1;
        repeat (settle - 1) @(negedge clk);
      end
      @(negedge clk);
      #1;
      start = 1'b1;
      drive_run = run;
      drive_word = 0;
      for (int word = 1; word < cycles; word++) begin
        @(negedge clk);
        #1;
        start = 1'b0;
        drive_word = word;
      end

      // Idle gap, not captured
      for (int i = 0; i < gap; i++) begin
        @(negedge clk);
        #1;
        start = 1'b0;
        drive_run = -1;
      end
      run++;
    end

    @(negedge clk);
    #1;
    start = 1'b0;
    drive_run = -1;
    repeat (NCO_DEPTH + 2) @(negedge clk);
    $fclose(words_fd);
    $fclose(capture_fd);
    if (run == 0) $fatal(1, "no runs in %s", vectors);
    if (unknown != 0) $fatal(1, "%0d captured words held unknown bits", unknown);
    $display("nco_tb: %0d runs, %0d words captured in %0d cycles", run, captured, cycle);
    $finish;
  end

endmodule
