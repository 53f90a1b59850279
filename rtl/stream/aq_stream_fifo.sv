// Record FIFO between the staging queues and the AXI writer
//
// A record takes its sequence number when it is written, and the counter also
// steps once for every drop counted in that cycle. Entries stay in the RAM
// until the writer releases them after an OKAY response, so bursts that failed
// can be sent again after a restart. A small prefetch buffer in front of the
// writer hides the read latency of the RAM.

`include "aq_assert.svh"

module aq_stream_fifo
  import aq_pkg::*;
#(
    parameter int unsigned DROP_COUNT_WIDTH = 5,
    localparam int unsigned Depth = RECORD_FIFO_DEPTH,
    localparam int unsigned PointerWidth = $clog2(Depth) + 1,
    localparam int unsigned SecondWidth = RECORD_SECOND_WIDTH
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // write side
    input  logic                                grant_i,
    output logic                                space_o,
    input  logic                                move_valid_i,
    input  record_desc_t                        move_record_i,
    input  logic         [DROP_COUNT_WIDTH-1:0] drop_count_i,
    output logic         [    PointerWidth-1:0] stored_o,
    // read side
    input  logic                                restart_i,
    output logic                                out_valid_o,
    output logic         [  AXI_DATA_WIDTH-1:0] out_beat_o,
    output logic         [     SecondWidth-1:0] out_second_o,
    input  logic                                out_pop_i,
    input  logic                                release_i,
    input  logic         [    PointerWidth-1:0] release_count_i
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned StoredSecondWidth = 2 * IQ_WIDTH + LRU_COUNT_WIDTH;
  localparam int unsigned TrackWidth = TRACK_EPOCH_WIDTH + 1;
  localparam int unsigned SideWidth = LRU_COUNT_WIDTH + 1 + TrackWidth;
  localparam int unsigned EntryWidth = AXI_DATA_WIDTH + StoredSecondWidth + 1 + TrackWidth;
  // Zeros between the shelved bit and the epoch, word 2 bits 7:5 of beat 1
  localparam int unsigned GapWidth = SecondWidth - StoredSecondWidth - 1 - TrackWidth;
  localparam int unsigned BufferDepth = 3;

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [EntryWidth-1:0] entry_t;

  pointer_t                 write_ptr_q;
  pointer_t                 read_ptr_q;
  pointer_t                 release_ptr_q;
  pointer_t                 reserved_q;
  logic     [SEQ_WIDTH-1:0] sequence_q;

  // Slots promised to the staging side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + pointer_t'(grant_i) - (release_i ? release_count_i : '0);
    end
  end

  // The count never passes Depth, a power of two, so its top bit alone tells a full FIFO
  assign space_o = !reserved_q[PointerWidth-1];

  // Sequence numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q <= '0;
    end else begin
      sequence_q <= sequence_q + SEQ_WIDTH'(move_valid_i) + SEQ_WIDTH'(drop_count_i);
    end
  end

  // Write
  logic   [   AXI_DATA_WIDTH-1:0] write_beat;
  logic   [StoredSecondWidth-1:0] write_second;
  logic                           write_shelved;
  logic   [       TrackWidth-1:0] write_track;
  logic                           fetch;
  entry_t                         fetch_data;

  aq_stream_format u_format (
      .record_i  (move_record_i),
      .sequence_i(sequence_q),
      .beat_o    (write_beat),
      .second_o  (write_second),
      .shelved_o (write_shelved),
      .track_o   (write_track)
  );

  // The LRU counts, the shelved bits and the tracking fields are kept in a narrow RAM of their own
  // beside the three 64-bit register files of the record. Padded into a fourth register file, 60 of
  // its 64 data pins were tied off, and the ties beside its pins left spacing faults that the router
  // could not clear.
  localparam int unsigned MainWidth = EntryWidth - SideWidth;

  aq_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(MainWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (move_valid_i),
      .waddr_i(write_ptr_q[AddrWidth-1:0]),
      .wdata_i({write_second[2*IQ_WIDTH-1:0], write_beat}),
      .re_i   (fetch),
      .raddr_i(read_ptr_q[AddrWidth-1:0]),
      .rdata_o(fetch_data[MainWidth-1:0])
  );

  aq_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(SideWidth)
  ) u_lru_ram (
      .clk_i  (clk_i),
      .we_i   (move_valid_i),
      .waddr_i(write_ptr_q[AddrWidth-1:0]),
      .wdata_i({write_track, write_shelved, write_second[StoredSecondWidth-1:2*IQ_WIDTH]}),
      .re_i   (fetch),
      .raddr_i(read_ptr_q[AddrWidth-1:0]),
      .rdata_o(fetch_data[EntryWidth-1:MainWidth])
  );

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      release_ptr_q <= '0;
    end else begin
      if (move_valid_i) begin
        write_ptr_q <= write_ptr_q + pointer_t'(1);
      end
      if (release_i) begin
        release_ptr_q <= release_ptr_q + release_count_i;
      end
      if (restart_i) begin
        read_ptr_q <= release_ptr_q;
      end else if (fetch) begin
        read_ptr_q <= read_ptr_q + pointer_t'(1);
      end
    end
  end

  assign stored_o = write_ptr_q - release_ptr_q;

  // Prefetch buffer
  entry_t       buffer_q       [BufferDepth];
  logic   [1:0] buffer_count_q;
  logic   [1:0] buffer_head_q;
  logic   [1:0] buffer_tail_q;
  logic         fetched_q;
  logic         push;

  function automatic logic [1:0] next_slot(input logic [1:0] slot);
    return (slot == 2'(BufferDepth - 1)) ? 2'd0 : slot + 2'd1;
  endfunction

  assign fetch = !restart_i && (read_ptr_q != write_ptr_q)
      && (3'(buffer_count_q) + 3'(fetched_q) < 3'(BufferDepth));
  assign push = fetched_q && !restart_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetched_q      <= 1'b0;
      buffer_count_q <= '0;
      buffer_head_q  <= '0;
      buffer_tail_q  <= '0;
    end else if (restart_i) begin
      fetched_q      <= 1'b0;
      buffer_count_q <= '0;
      buffer_head_q  <= '0;
      buffer_tail_q  <= '0;
    end else begin
      fetched_q      <= fetch;
      buffer_count_q <= buffer_count_q + 2'(push) - 2'(out_pop_i);
      if (push) begin
        buffer_tail_q <= next_slot(buffer_tail_q);
      end
      if (out_pop_i) begin
        buffer_head_q <= next_slot(buffer_head_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      buffer_q[buffer_tail_q] <= fetch_data;
    end
  end

  assign out_valid_o = buffer_count_q != 2'd0;
  // Pick the slot by its three legal values, so that no read can pass the end
  entry_t out_entry;

  assign out_entry = (buffer_head_q == 2'd2) ? buffer_q[2]
                   : buffer_head_q[0] ? buffer_q[1] : buffer_q[0];
  assign out_beat_o = out_entry[AXI_DATA_WIDTH-1:0];
  assign out_second_o = {
    out_entry[EntryWidth-1-:TrackWidth], GapWidth'(0), out_entry[AXI_DATA_WIDTH+:StoredSecondWidth+1]
  };

  // Checks
  `AQ_ASSERT(a_no_overflow, move_valid_i |-> stored_o != pointer_t'(Depth), clk_i, rst_ni)
  `AQ_ASSERT(a_reserved_bound, reserved_q <= pointer_t'(Depth), clk_i, rst_ni)
  `AQ_ASSERT(a_space_full, space_o == (reserved_q != pointer_t'(Depth)), clk_i, rst_ni)
  `AQ_STATIC_ASSERT(s_depth_power, Depth == 2 ** (PointerWidth - 1))
  `AQ_STATIC_ASSERT(s_gap_width, GapWidth == 3)
  `AQ_ASSERT(a_grant_has_space, grant_i |-> space_o, clk_i, rst_ni)
  `AQ_ASSERT(a_pop_nonempty, out_pop_i |-> out_valid_o, clk_i, rst_ni)
  `AQ_ASSERT(a_release_fetched,
             release_i |-> release_count_i <= pointer_t'(read_ptr_q - release_ptr_q), clk_i, rst_ni)
  `AQ_ASSERT(a_read_behind_write, pointer_t'(write_ptr_q - read_ptr_q) <= pointer_t'(Depth), clk_i,
             rst_ni)
  `AQ_ASSERT(a_out_known, out_valid_o |-> !$isunknown({out_second_o, out_beat_o}), clk_i, rst_ni)

  // Every written number follows the previous one plus the drops counted in between
`ifdef AQ_ASSERTIONS_ON
  logic [SEQ_WIDTH-1:0] last_written_q;
  logic [SEQ_WIDTH-1:0] drops_since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_written_q <= '1;
      drops_since_q  <= '0;
    end else if (move_valid_i) begin
      last_written_q <= sequence_q;
      drops_since_q  <= SEQ_WIDTH'(drop_count_i);
    end else begin
      drops_since_q <= drops_since_q + SEQ_WIDTH'(drop_count_i);
    end
  end

  `AQ_ASSERT(a_sequence_contiguous,
             move_valid_i |-> sequence_q == last_written_q + drops_since_q + SEQ_WIDTH'(1), clk_i,
             rst_ni)
`endif

endmodule
