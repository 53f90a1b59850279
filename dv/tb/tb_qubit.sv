// Qubits: each engine trigger must carry the pulse of the drawn outcome, at the fixed latency

module tb_qubit
  import aq_pkg::*;
#(
    parameter int unsigned NumQubits = 16
) (
    input  logic                                     clk_i,
    input  longint                                   cycle_i,
    input  logic [NumQubits-1:0]                     window_end_i,
    input  logic [NumQubits-1:0]                     valid_i,
    input  logic [NumQubits-1:0][PULSE_ID_WIDTH-1:0] pulse_i,
    output int                                       checked_o
);

  // Latency search limit, well past the feedback limit
  localparam int unsigned SearchLimit = 64;

  // Window kinds of the outcome file, where 0 is a reset without the LRU flag
  localparam int KindResetLru = 1;
  localparam int KindPlainLru = 2;

  int pi_pulse[NumQubits][$];
  int identity_pulse[NumQubits][$];
  int lru_pulse[NumQubits][$];
  int window_kind[NumQubits][$];
  int outcomes[NumQubits][$];
  longint window_end[NumQubits][$];
  int errors = 0;
  int checked = 0;
  int latency_min = 1 << 30;
  int latency_max = -1;

  // Group resets: members, first and last window ends, bound, and the play after the release
  typedef struct {
    logic [NumQubits-1:0] members;
    longint first_end;
    longint last_end;
    longint bound;
    int pulse;
    int ts;
    logic [NumQubits-1:0] seen;
    longint act[NumQubits];
  } group_reset_t;

  group_reset_t group_resets[$];
  int groups_checked = 0;
  longint worst_margin = 1 << 40;

  assign checked_o = checked;

  // Each window that decides an engine trigger: drawn outcome, the pi, identity and lru pulse IDs
  // of its shot, and its kind
  task automatic load(input string case_dir);
    string path;
    int fd;
    int qubit;
    int drawn;
    int pi;
    int identity;
    int lru;
    int kind;
    path = {case_dir, "/outcomes.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d %d %d %d %d %d\n", qubit, drawn, pi, identity, lru, kind) == 6) begin
      outcomes[qubit].push_back(drawn);
      pi_pulse[qubit].push_back(pi);
      identity_pulse[qubit].push_back(identity);
      lru_pulse[qubit].push_back(lru);
      window_kind[qubit].push_back(kind);
    end
    $fclose(fd);

    path = {case_dir, "/groups.txt"};
    fd = $fopen(path, "r");
    if (fd != 0) begin
      group_reset_t entry;
      logic [63:0] mask;
      while ($fscanf(fd, "%h %d %d %d %d %d\n", mask, entry.first_end, entry.last_end, entry.bound,
                     entry.pulse, entry.ts) == 6) begin
        entry.members = mask[NumQubits-1:0];
        entry.seen = '0;
        group_resets.push_back(entry);
      end
      $fclose(fd);
    end
  endtask

  function automatic void report();
    for (int q = 0; q < NumQubits; q++) begin
      if (outcomes[q].size() != 0 || window_end[q].size() != 0) begin
        errors++;
        $display("ERROR: qubit %0d: %0d outcomes and %0d windows left unchecked", q,
                 outcomes[q].size(), window_end[q].size());
      end
    end
    if (checked != 0)
      $display("qubit: %0d engine triggers, feedback latency at the ports %0d..%0d cycles",
               checked, latency_min, latency_max);
    if (group_resets.size() != 0) begin
      errors++;
      $display("ERROR: %0d group resets never released all their members", group_resets.size());
    end
    if (groups_checked != 0)
      $display("qubit: %0d group resets, worst margin to the completion bound %0d cycles",
               groups_checked, worst_margin);
  endfunction

  // A group is released as a whole once every member is done. The play after the release shows
  // at the port when each member was released: all in one cycle, after the last member's last
  // result, and within the bound
  always @(posedge clk_i) begin
    for (int q = 0; q < NumQubits; q++) begin
      if (valid_i[q] === 1'b1) begin
        for (int n = 0; n < group_resets.size(); n++) begin
          if (group_resets[n].members[q] && !group_resets[n].seen[q] &&
              int'(pulse_i[q]) == group_resets[n].pulse && cycle_i > group_resets[n].first_end) begin
            group_resets[n].seen[q] = 1'b1;
            group_resets[n].act[q] = cycle_i - longint'(PLAY_LATENCY);
            if (cycle_i <= group_resets[n].last_end + longint'(RESULT_LATENCY)) begin
              errors++;
              $display("ERROR: qubit %0d plays at cycle %0d before its group's last result (window end %0d)",
                       q, cycle_i, group_resets[n].last_end);
            end
            break;
          end
        end
      end
    end
    for (int n = group_resets.size() - 1; n >= 0; n--) begin
      if (group_resets[n].seen == group_resets[n].members) begin
        longint release_cycle;
        longint margin;
        release_cycle = -1;
        for (int q = 0; q < NumQubits; q++) begin
          if (group_resets[n].members[q]) begin
            if (release_cycle >= 0 && group_resets[n].act[q] - group_resets[n].ts != release_cycle) begin
              errors++;
              $display("ERROR: group of qubits %h released in cycles %0d and %0d", group_resets[n].members,
                       release_cycle, group_resets[n].act[q] - group_resets[n].ts);
            end
            release_cycle = group_resets[n].act[q] - group_resets[n].ts;
          end
        end
        margin = group_resets[n].bound - release_cycle;
        if (margin < worst_margin) worst_margin = margin;
        if (margin < 0) begin
          errors++;
          $display("ERROR: group of qubits %h released in cycle %0d, %0d cycles past its bound",
                   group_resets[n].members, release_cycle, -margin);
        end
        groups_checked++;
        group_resets.delete(n);
      end
    end
  end

  // Pulse that a drawn outcome asks for, or -1 where the window may not trigger
  function automatic int wanted_pulse(input int q, input int drawn, input int kind);
    if (kind == KindPlainLru)
      return drawn == int'(STATE_LEAKAGE) ? lru_pulse[q][0] : identity_pulse[q][0];
    if (drawn == int'(STATE_EXCITED)) return pi_pulse[q][0];
    if (drawn == int'(STATE_GROUND)) return identity_pulse[q][0];
    if (drawn == int'(STATE_LEAKAGE) && kind == KindResetLru) return lru_pulse[q][0];
    return -1;
  endfunction

  function automatic void drop_outcome(input int q);
    void'(outcomes[q].pop_front());
    void'(pi_pulse[q].pop_front());
    void'(identity_pulse[q].pop_front());
    void'(lru_pulse[q].pop_front());
    void'(window_kind[q].pop_front());
  endfunction

  // The ADC model marks the port cycle of the last word of every window that an engine trigger
  // follows: first and herald windows of resets and plain windows with the LRU flag
  always @(posedge clk_i) begin
    for (int q = 0; q < NumQubits; q++) begin
      if (window_end_i[q]) window_end[q].push_back(cycle_i);

      if (valid_i[q] === 1'b1 && window_end[q].size() != 0) begin
        int latency;
        latency = int'(cycle_i - window_end[q][0]);
        if (latency >= int'(RESULT_LATENCY) && latency <= int'(SearchLimit)) begin
          int drawn;
          int want;
          void'(window_end[q].pop_front());
          drawn = -1;
          want = -1;
          if (outcomes[q].size() != 0) begin
            drawn = outcomes[q][0];
            want = wanted_pulse(q, drawn, window_kind[q][0]);
            drop_outcome(q);
          end
          checked++;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
          if (want < 0) begin
            errors++;
            $display("ERROR: qubit %0d: engine trigger at cycle %0d, but no outcome asks for one", q,
                     cycle_i);
          end else if (int'(pulse_i[q]) != want) begin
            errors++;
            $display("ERROR: qubit %0d: drawn %0d, engine pulse %0d at cycle %0d, expected %0d",
                     q, drawn, pulse_i[q], cycle_i, want);
          end
          if (latency != int'(FEEDBACK_LATENCY) || latency > int'(FEEDBACK_LIMIT)) begin
            errors++;
            $display("ERROR: qubit %0d: feedback latency %0d cycles at cycle %0d, expected %0d", q,
                     latency, cycle_i, FEEDBACK_LATENCY);
          end
        end
      end

      if (window_end[q].size() != 0 && cycle_i - window_end[q][0] > longint'(SearchLimit)) begin
        errors++;
        $display("ERROR: qubit %0d: no engine trigger within %0d cycles of the window ending at %0d",
                 q, SearchLimit, window_end[q][0]);
        void'(window_end[q].pop_front());
        if (outcomes[q].size() != 0) drop_outcome(q);
      end
    end
  end

endmodule
