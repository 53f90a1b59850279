// Instruction fetch of a sequencer lane

`include "aq_assert.svh"

// The lane's program RAM is read one word per cycle into a small queue that runs ahead of the
// issue stages. A jump drops the queue and reads its target in the same cycle. Past the last
// word we queue a run-off marker instead of a read, so the lane halts in program order. The
// lane passes a host request only while it is stopped or halted, when nothing is fetched.

module aq_seq_fetch
  import aq_pkg::*;
#(
    parameter int unsigned DEPTH = INSTR_DEPTH,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input  logic                     clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions disable on this reset
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // lane control
    input  logic                     enable_i,
    input  logic                     flush_i,
    input  logic                     start_i,
    input  logic                     jump_i,
    input  pc_t                      jump_pc_i,
    input  logic                     pop_i,
    output logic                     read_o,
    // oldest queued word
    output logic                     valid_o,
    output instr_t                   instr_o,
    output pc_t                      pc_o,
    output logic                     runoff_o,
    output logic                     target_o,
    // host port
    input  logic                     host_req_i,
    input  logic                     host_we_i,
    input  pc_t                      host_addr_i,
    input  logic   [INSTR_WIDTH-1:0] host_wdata_i,
    output logic   [INSTR_WIDTH-1:0] host_rdata_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned PtrWidth = $clog2(QUEUE_DEPTH);
  localparam int unsigned CountWidth = $clog2(QUEUE_DEPTH + 1);
  localparam logic [PC_WIDTH:0] EndPc = (PC_WIDTH + 1)'(DEPTH);
  localparam pc_t LastPc = pc_t'(DEPTH - 1);

  typedef struct packed {
    instr_t instr;
    pc_t    pc;
    logic   runoff;
    logic   target;
  } entry_t;

  `AQ_STATIC_ASSERT(depth_fits_pc, DEPTH <= 2 ** PC_WIDTH && DEPTH >= 2)
  `AQ_STATIC_ASSERT(queue_power_of_two, QUEUE_DEPTH >= 2 && 2 ** PtrWidth == QUEUE_DEPTH)

  logic [PC_WIDTH:0] next_pc_q;
  logic ended_q;

  logic inflight_q;
  pc_t inflight_pc_q;
  logic inflight_runoff_q;
  logic inflight_target_q;

  entry_t entries_q[QUEUE_DEPTH];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;

  logic drop;
  logic at_end;
  logic want;
  logic step;
  logic read;
  logic marker;
  logic push;
  logic [AddrWidth-1:0] ram_addr;
  logic [INSTR_WIDTH-1:0] ram_rdata;
  entry_t head;

  // Read decision
  assign drop = flush_i || start_i || jump_i;
  assign at_end = next_pc_q == EndPc;
  assign want = enable_i && !ended_q
      && (CountWidth + 1)'(count_q) + (CountWidth + 1)'(inflight_q) < (CountWidth + 1)'(QUEUE_DEPTH);
  assign step = want && !drop;
  assign read = jump_i || (step && !at_end);
  assign marker = step && at_end;
  assign push = inflight_q && !drop;

  assign read_o = read;

  // Program RAM
  always_comb begin
    if (host_req_i) begin
      ram_addr = host_addr_i[AddrWidth-1:0];
    end else if (jump_i) begin
      ram_addr = jump_pc_i[AddrWidth-1:0];
    end else begin
      ram_addr = next_pc_q[AddrWidth-1:0];
    end
  end

  aq_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(INSTR_WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (host_req_i || read),
      .we_i   (host_req_i && host_we_i),
      .addr_i (ram_addr),
      .wdata_i(host_wdata_i),
      .rdata_o(ram_rdata)
  );

  assign host_rdata_o = ram_rdata;

  // Next sequential address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_pc_q <= '0;
      ended_q   <= 1'b0;
    end else if (jump_i) begin
      next_pc_q <= (PC_WIDTH + 1)'(jump_pc_i) + 1'b1;
      ended_q   <= 1'b0;
    end else if (start_i) begin
      next_pc_q <= '0;
      ended_q   <= 1'b0;
    end else if (read) begin
      next_pc_q <= next_pc_q + 1'b1;
    end else if (marker) begin
      ended_q <= 1'b1;
    end
  end

  // Read in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= read || marker;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read || marker) begin
      inflight_runoff_q <= marker;
      inflight_target_q <= jump_i;
      if (jump_i) begin
        inflight_pc_q <= jump_pc_i;
      end else if (marker) begin
        inflight_pc_q <= LastPc;
      end else begin
        inflight_pc_q <= next_pc_q[PC_WIDTH-1:0];
      end
    end
  end

  // Queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (drop) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop_i) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop_i);
    end
  end

  // The word is written even in a flush cycle, which resets the pointers, to keep the flush off
  // the enables of the whole queue.
  always_ff @(posedge clk_i) begin
    if (inflight_q) begin
      entries_q[write_ptr_q] <= '{
          instr: inflight_runoff_q ? '0 : ram_rdata,
          pc: inflight_pc_q,
          runoff: inflight_runoff_q,
          target: inflight_target_q
      };
    end
  end

  assign head = entries_q[read_ptr_q];
  assign valid_o = count_q != '0;
  assign instr_o = head.instr;
  assign pc_o = head.pc;
  assign runoff_o = head.runoff;
  assign target_o = head.target;

  // Checks
  `AQ_ASSERT(host_only_when_quiet, host_req_i |-> !read, clk_i, rst_ni)
  `AQ_ASSERT(host_addr_in_range, host_req_i |-> 32'(host_addr_i) < DEPTH, clk_i, rst_ni)
  `AQ_ASSERT(jump_in_range, jump_i |-> 32'(jump_pc_i) < DEPTH, clk_i, rst_ni)
  `AQ_ASSERT(pop_when_valid, pop_i |-> valid_o, clk_i, rst_ni)
  `AQ_ASSERT(no_overflow, push |-> count_q < CountWidth'(QUEUE_DEPTH) || pop_i, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(valid_known, valid_o, clk_i, rst_ni)
  `AQ_COVER(queue_full, count_q == CountWidth'(QUEUE_DEPTH), clk_i, rst_ni)
  `AQ_COVER(runoff_queued, push && inflight_runoff_q, clk_i, rst_ni)

endmodule
