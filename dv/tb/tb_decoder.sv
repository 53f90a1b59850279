// Decoder port: scripted TREADY, the AXI4-Stream rules and the beat checker

module tb_decoder
  import aq_pkg::*;
#(
    parameter int unsigned Depth = 1 << 17
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  longint                        cycle_i,
    input  logic                          valid_i,
    input  logic [DECODER_DATA_WIDTH-1:0] data_i,
    output logic                          ready_o,
    output int                            errors_o,
    output int                            taken_o,
    output int                            kind_o
);

  typedef struct {
    longint cycle;
    int cut;
    int kind;
    longint last;
    logic [DECODER_DATA_WIDTH-1:0] word;
  } beat_t;

  logic stimulus[Depth];
  beat_t expected[$];
  int errors = 0;
  int taken = 0;
  int kinds[5] = '{default: 0};
  int skipped = 0;
  int resets = 0;
  int taken_before_reset = 0;
  int longest_wait = 0;
  longint latency_least = -1;
  longint latency_most = -1;
  int wait_cycles = 0;
  bit loaded = 0;

  // Port state of the cycle before, for the hold rule and the reset rule
  int cycles_out_of_reset = 0;
  logic held_valid = 1'b0;
  logic [DECODER_DATA_WIDTH-1:0] held_data;
  bit have_seq = 0;
  logic [DECODER_SEQ_WIDTH-1:0] last_seq;

  assign errors_o = errors;
  assign taken_o = taken;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 30) $display("ERROR: decoder at cycle %0d: %s", cycle_i, message);
  endfunction

  task automatic load(input string case_dir);
    string path;
    int fd;
    beat_t entry;
    for (int unsigned n = 0; n < Depth; n++) stimulus[n] = 1'b1;
    path = {case_dir, "/dec_ready.mem"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    $fclose(fd);
    $readmemb(path, stimulus);

    path = {case_dir, "/decoder.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(fd, "%d %d %d %d %h\n", entry.cycle, entry.cut, entry.kind, entry.last,
                   entry.word) == 5)
      expected.push_back(entry);
    $fclose(fd);
    loaded = 1;
  endtask

  function automatic int missing();
    int count = 0;
    foreach (expected[n]) begin
      count++;
      if (count <= 20)
        $display("ERROR: decoder: expected beat %h (due in %0d) never came", expected[n].word,
                 expected[n].cycle);
    end
    return count;
  endfunction

  function automatic void report();
    $display("decoder: %0d beats taken (%0d plain, %0d first, %0d herald, %0d halt), %0d numbers skipped, longest wait with TREADY low %0d cycles",
             taken, kinds[1], kinds[2], kinds[3], kinds[4], skipped, longest_wait);
    if (resets != 0)
      $display("decoder: %0d of them taken before the %0d global reset(s) that cut a run",
               taken_before_reset, resets);
    if (latency_least >= 0)
      $display("decoder: last converter word to the beat taken, %0d to %0d cycles", latency_least,
               latency_most);
  endfunction

  always @(posedge clk_i) begin
    longint next;
    next = cycle_i + 1;
    ready_o <= 1'b1;
    if (next >= 0 && next < longint'(Depth)) ready_o <= stimulus[next[$clog2(Depth)-1:0]];
  end

  // A reset ends the run it cuts. The model lists only the beats taken before rst_ni fell, so
  // every one of them left in the queue is missing
  task automatic cut_run();
    while (expected.size() > 0 && expected[0].cut != 0) begin
      fail($sformatf("beat %h due in %0d never came before the reset", expected[0].word,
                     expected[0].cycle));
      void'(expected.pop_front());
    end
    have_seq = 0;
    resets++;
  endtask

  // The cycle that just ended, against the ready that was driven in it
  always @(posedge clk_i) begin
    kind_o <= 0;
    if (loaded && cycle_i > -6) begin
      if (rst_ni !== 1'b1 || cycles_out_of_reset == 0) begin
        if (valid_i !== 1'b0) fail("dec_tvalid_o not low in reset or in the first cycle after it");
        if (rst_ni !== 1'b1 && cycles_out_of_reset != 0) cut_run();
        held_valid = 1'b0;
      end else begin
        if ($isunknown(valid_i)) fail("dec_tvalid_o unknown");
        if (valid_i === 1'b1 && $isunknown(data_i)) fail($sformatf("unknown data %h", data_i));
        if (held_valid && valid_i !== 1'b1) fail("a waiting beat left the port before it was taken");
        if (held_valid && valid_i === 1'b1 && data_i !== held_data)
          fail($sformatf("a waiting beat changed from %h to %h", held_data, data_i));
        if (valid_i === 1'b1 && ready_o !== 1'b1) wait_cycles++;
        else wait_cycles = 0;
        if (wait_cycles > longest_wait) longest_wait = wait_cycles;
        if (valid_i === 1'b1 && ready_o === 1'b1) check_beat();
        held_valid = valid_i === 1'b1 && ready_o !== 1'b1;
        held_data = data_i;
      end
      cycles_out_of_reset = rst_ni === 1'b1 ? cycles_out_of_reset + 1 : 0;
    end
  end

  task automatic check_beat();
    beat_t want;
    decoder_beat_t beat;
    beat = decoder_beat_t'(data_i);
    taken++;
    if (have_seq) skipped += int'(DECODER_SEQ_WIDTH'(beat.seq - last_seq - 1'b1));
    have_seq = 1;
    last_seq = beat.seq;
    if (beat.reserved != '0) fail($sformatf("reserved bits set in %h", data_i));
    if (expected.size() == 0) begin
      fail($sformatf("unexpected beat %h", data_i));
      return;
    end
    want = expected.pop_front();
    if (data_i !== want.word)
      fail($sformatf("beat %h, expected %h (seq %0d qubit %0d)", data_i, want.word,
                     want.word[DECODER_DATA_WIDTH-1-:DECODER_SEQ_WIDTH], want.word[83:80]));
    else if (want.cycle >= 0 && want.cycle != cycle_i)
      fail($sformatf("beat %h taken in %0d, due in %0d", data_i, cycle_i, want.cycle));
    kinds[want.kind]++;
    if (want.cut != 0) taken_before_reset++;
    if (want.last >= 0) begin
      if (latency_least < 0 || cycle_i - want.last < latency_least) latency_least = cycle_i - want.last;
      if (cycle_i - want.last > latency_most) latency_most = cycle_i - want.last;
    end
    kind_o <= want.kind;
  endtask

endmodule
