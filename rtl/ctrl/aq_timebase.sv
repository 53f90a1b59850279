// Cycle counter and shot strobes

`include "aq_assert.svh"

// now_o counts clock cycles from reset. Between a start and the end of the run the block sends
// shot strobes from software, from the external trigger or from its own period, each with its
// number in the run, and it ends the run by itself after the programmed number of strobes.

module aq_timebase
  import aq_pkg::*;
(
    input  logic          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on this reset
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  timebase_cfg_t cfg_i,
    input  timebase_cmd_t cmd_i,
    input  logic          trig_i,
    output time_t         now_o,
    output logic          shot_strobe_o,
    output shot_t         shot_number_o,
    output logic          running_o,
    output logic          done_o
);

  localparam int unsigned TimeHalf = TIME_WIDTH / 2;
  localparam int unsigned CountHalf = 16;
  localparam logic [31:0] MinPeriod = 32'd2;

  `AQ_STATIC_ASSERT(trigger_latency, TRIG_CAPTURE_LATENCY == 2)
  `AQ_STATIC_ASSERT(even_time_width, 2 * TimeHalf == TIME_WIDTH)
  `AQ_STATIC_ASSERT(count_halves, 2 * CountHalf == SHOT_WIDTH)

  logic [TimeHalf-1:0] now_low_q;
  logic [TimeHalf-1:0] now_high_q;
  logic low_full_q;
  logic trig_q;
  logic trig_last_q;
  logic running_q;
  logic done_q;
  logic strobe_q;
  shot_t number_q;
  logic [CountHalf-1:0] decided_low_q;
  logic [CountHalf-1:0] decided_high_q;
  logic [31:0] period_q;
  logic [31:0] repetitions_q;
  logic [CountHalf-1:0] countdown_low_q;
  logic [CountHalf-1:0] countdown_high_q;
  logic [31:0] period_next;
  logic period_low_zero_q;
  logic period_low_one_q;
  logic period_high_zero_q;
  logic low_zero_q;
  logic low_one_q;
  logic high_zero_q;
  logic period_due;
  logic limit;
  logic active;
  logic fire;
  logic send;

  // Cycle counter
  // Wide counters here step in halves, the upper half on a carry taken from the lower one. The
  // carry of the cycle counter is flagged a cycle early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_low_q  <= '0;
      now_high_q <= '0;
      low_full_q <= 1'b0;
    end else begin
      now_low_q  <= now_low_q + 1'b1;
      low_full_q <= now_low_q == {{(TimeHalf - 1) {1'b1}}, 1'b0};
      if (low_full_q) begin
        now_high_q <= now_high_q + 1'b1;
      end
    end
  end

  // Trigger input register and edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_q <= 1'b0;
      trig_last_q <= 1'b0;
    end else begin
      trig_q <= trig_i;
      trig_last_q <= trig_q;
    end
  end

  // Configuration, registered because it only changes between runs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= MinPeriod;
      period_low_zero_q <= 1'b0;
      period_low_one_q <= 1'b0;
      period_high_zero_q <= 1'b1;
      repetitions_q <= '0;
    end else begin
      period_q <= period_next;
      period_low_zero_q <= period_next[CountHalf-1:0] == '0;
      period_low_one_q <= period_next[CountHalf-1:0] == CountHalf'(1);
      period_high_zero_q <= period_next[31:CountHalf] == '0;
      repetitions_q <= cfg_i.repetitions;
    end
  end

  assign period_next = cfg_i.period < MinPeriod ? MinPeriod : cfg_i.period;

  // Strobe sources
  assign period_due = high_zero_q && (low_zero_q || low_one_q);
  assign limit = repetitions_q != '0 && {decided_high_q, decided_low_q} == repetitions_q;
  assign active = running_q && !cmd_i.stop && !limit;
  assign send = active && fire;

  always_comb begin
    unique case (cfg_i.source)
      SHOT_SOFTWARE: fire = cmd_i.soft_shot;
      SHOT_EXTERNAL: fire = trig_q && !trig_last_q;
      SHOT_PERIODIC: fire = period_due;
      default: fire = 1'b0;
    endcase
  end

  // Run and strobes
  // A start wins over a stop or a strobe request in the same cycle. The periodic source fires
  // on the start itself, so its first strobe comes in the next cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      done_q <= 1'b0;
      strobe_q <= 1'b0;
    end else if (cmd_i.start) begin
      running_q <= 1'b1;
      done_q <= 1'b0;
      strobe_q <= cfg_i.source == SHOT_PERIODIC;
    end else begin
      strobe_q <= send;
      if (running_q && (cmd_i.stop || limit)) begin
        running_q <= 1'b0;
        done_q <= !cmd_i.stop;
      end
    end
  end

  // Strobes decided in this run, the one on the outputs next cycle included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      number_q <= '0;
      decided_low_q <= '0;
      decided_high_q <= '0;
    end else if (cmd_i.start) begin
      number_q <= '0;
      decided_low_q <= CountHalf'(cfg_i.source == SHOT_PERIODIC);
      decided_high_q <= '0;
    end else if (send) begin
      number_q <= {decided_high_q, decided_low_q};
      decided_low_q <= decided_low_q + 1'b1;
      if (decided_low_q == '1) begin
        decided_high_q <= decided_high_q + 1'b1;
      end
    end
  end

  // Period count, down to one
  // The zero and one tests of both halves are kept in flags next to the count, so that the strobe
  // decision and the borrow into the upper half start from registers.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      countdown_low_q <= '0;
      countdown_high_q <= '0;
      low_zero_q <= 1'b1;
      low_one_q <= 1'b0;
      high_zero_q <= 1'b1;
    end else if (cmd_i.start || send) begin
      {countdown_high_q, countdown_low_q} <= period_q;
      low_zero_q <= period_low_zero_q;
      low_one_q <= period_low_one_q;
      high_zero_q <= period_high_zero_q;
    end else if (!period_due) begin
      countdown_low_q <= countdown_low_q - 1'b1;
      low_zero_q <= low_one_q;
      low_one_q <= countdown_low_q == CountHalf'(2);
      if (low_zero_q) begin
        countdown_high_q <= countdown_high_q - 1'b1;
        high_zero_q <= countdown_high_q == CountHalf'(1);
      end
    end
  end

  `AQ_ASSERT(
      countdown_flags,
      {low_zero_q, low_one_q, high_zero_q} == {countdown_low_q == '0, countdown_low_q == CountHalf'(1), countdown_high_q == '0},
      clk_i, rst_ni)

  assign now_o = {now_high_q, now_low_q};
  assign shot_strobe_o = strobe_q;
  assign shot_number_o = number_q;
  assign running_o = running_q;
  assign done_o = done_q;

  // Checks
  `AQ_ASSERT(strobe_only_running, shot_strobe_o |-> running_o, clk_i, rst_ni)
  `AQ_ASSERT(now_counts, now_o != '0 |-> now_o == $past(now_o) + 1'b1, clk_i, rst_ni)
  `AQ_ASSERT(done_after_run, done_o |-> !running_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(outputs_known, {shot_strobe_o, running_o, done_o}, clk_i, rst_ni)
  `AQ_COVER(run_completed, $rose(done_o), clk_i, rst_ni)

endmodule
