// AXI4 write master that moves records from the FIFO into the host ring
//
// A burst takes the records waiting in the FIFO, up to 16 beats, and stays
// inside one 256-byte block of the ring, which keeps it clear of 4 KB
// boundaries and of the ring end. We plan a burst only when the ring has room
// for it on top of the bursts in flight, and move head by a burst when its OKAY
// comes back. After a failed response nothing new is planned until software
// restarts the stream, and the FIFO then sends the unacknowledged records again.
// A tail that software sets ahead of head, or more than a ring behind it, sets
// a sticky tail error until the next start.

`include "aq_assert.svh"

module aq_stream_writer
  import aq_pkg::*;
#(
    localparam int unsigned PointerWidth = $clog2(RECORD_FIFO_DEPTH) + 1,
    localparam int unsigned SecondWidth  = RECORD_SECOND_WIDTH
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  stream_cfg_t                        cfg_i,
    // record FIFO
    input  logic                               written_i,
    input  logic                               pending_i,
    input  logic        [    PointerWidth-1:0] stored_i,
    output logic                               restart_o,
    input  logic                               out_valid_i,
    input  logic        [  AXI_DATA_WIDTH-1:0] out_beat_i,
    input  logic        [     SecondWidth-1:0] out_second_i,
    output logic                               out_pop_o,
    output logic                               release_o,
    output logic        [    PointerWidth-1:0] release_count_o,
    // status
    output logic        [                31:0] head_o,
    output logic                               error_o,
    output logic                               tail_error_o,
    output logic                               busy_o,
    // AXI4 write master
    output logic                               m_axi_awvalid_o,
    input  logic                               m_axi_awready_i,
    output logic        [    AXI_ID_WIDTH-1:0] m_axi_awid_o,
    output logic        [  AXI_ADDR_WIDTH-1:0] m_axi_awaddr_o,
    output logic        [                 7:0] m_axi_awlen_o,
    output logic        [                 2:0] m_axi_awsize_o,
    output logic        [                 1:0] m_axi_awburst_o,
    output logic                               m_axi_wvalid_o,
    input  logic                               m_axi_wready_i,
    output logic        [  AXI_DATA_WIDTH-1:0] m_axi_wdata_o,
    output logic        [AXI_DATA_WIDTH/8-1:0] m_axi_wstrb_o,
    output logic                               m_axi_wlast_o,
    input  logic                               m_axi_bvalid_i,
    output logic                               m_axi_bready_o,
    input  logic        [    AXI_ID_WIDTH-1:0] m_axi_bid_i,
    input  logic        [                 1:0] m_axi_bresp_i
);

  localparam int unsigned BeatShift = $clog2(AXI_DATA_WIDTH / 8);
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned BeatCountWidth = $clog2(MaxBeats) + 1;
  localparam int unsigned BlockShift = BeatShift + $clog2(MaxBeats);
  localparam int unsigned MaxBursts = STREAM_MAX_BURSTS;
  localparam int unsigned BurstPointerWidth = $clog2(MaxBursts) + 1;
  localparam int unsigned MinRingLog2 = 12;
  localparam int unsigned MaxRingLog2 = 24;
  // Cycles from a restart until the room pipeline reflects the new ring
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);
  // Longest wait for more records before a short burst goes out, and the longer one while half of
  // the bursts are in flight
  localparam int unsigned MaxWait = 15;
  localparam int unsigned MaxCrowdedWait = 31;
  localparam int unsigned WaitWidth = $clog2(MaxCrowdedWait + 1);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] BurstIncr = 2'b01;

  typedef logic [31:0] pointer_t;
  typedef logic [BeatCountWidth-1:0] beats_t;
  typedef logic [BurstPointerWidth-1:0] burst_ptr_t;
  typedef logic [$clog2(MaxBeats)-1:0] burst_len_t;

  // Configuration
  logic                           enable_q;
  pointer_t                       tail_q;
  logic                           full_mode_q;
  logic     [ AXI_ADDR_WIDTH-1:0] base_q;
  pointer_t                       size_q;
  pointer_t                       mask_q;

  logic     [RING_SIZE_WIDTH-1:0] size_log2;
  pointer_t                       size_d;
  pointer_t                       mask_d;

  always_comb begin
    if (cfg_i.ring_size_log2 < RING_SIZE_WIDTH'(MinRingLog2)) begin
      size_log2 = RING_SIZE_WIDTH'(MinRingLog2);
    end else if (cfg_i.ring_size_log2 > RING_SIZE_WIDTH'(MaxRingLog2)) begin
      size_log2 = RING_SIZE_WIDTH'(MaxRingLog2);
    end else begin
      size_log2 = cfg_i.ring_size_log2;
    end
    for (int b = 0; b < 32; b++) begin
      size_d[b] = size_log2 == RING_SIZE_WIDTH'(b);
      mask_d[b] = size_log2 > RING_SIZE_WIDTH'(b);
    end
  end

  // Control state
  logic                         active_q;
  logic                         armed_q;
  logic                         failed_q;
  logic                         error_q;
  logic       [SettleWidth-1:0] settle_q;
  logic                         start;
  logic                         plan;

  // Burst bookkeeping
  burst_len_t                   burst_len_q    [MaxBursts];
  burst_ptr_t                   plan_ptr_q;
  burst_ptr_t                   data_ptr_q;
  burst_ptr_t                   response_ptr_q;
  burst_ptr_t                   outstanding;

  assign outstanding = plan_ptr_q - response_ptr_q;

  // The response is registered at the port. bready stays high, so the stage never holds a response
  // back, and the writer acts on it one cycle after bvalid.
  logic       response_q;
  logic [1:0] response_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q <= 1'b0;
    end else begin
      response_q <= m_axi_bvalid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    response_resp_q <= m_axi_bresp_i;
  end

  // Response side
  logic       response;
  logic       response_okay;
  logic       response_failed;
  logic       advance;
  burst_len_t response_len;
  beats_t     response_beats;

  assign response = response_q;
  assign response_okay = response_resp_q == RespOkay;
  assign response_failed = response && !response_okay;
  assign advance = response && response_okay && !failed_q;
  assign response_len = burst_len_q[response_ptr_q[BurstPointerWidth-2:0]];
  assign response_beats = beats_t'(response_len) + beats_t'(1);

  // Start when enabled and idle, and after a failure only once enable was cleared
  assign start = enable_q && !active_q && armed_q && outstanding == '0 && !m_axi_wvalid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      tail_q   <= '0;
      active_q <= 1'b0;
      armed_q  <= 1'b1;
      failed_q <= 1'b0;
      error_q  <= 1'b0;
      settle_q <= '0;
    end else begin
      enable_q <= cfg_i.enable;
      tail_q   <= cfg_i.tail;

      if (start) begin
        active_q <= 1'b1;
      end else if (!enable_q || response_failed) begin
        active_q <= 1'b0;
      end

      if (!enable_q) begin
        armed_q <= 1'b1;
      end else if (response_failed) begin
        armed_q <= 1'b0;
      end

      if (start) begin
        failed_q <= 1'b0;
        error_q  <= 1'b0;
      end else if (response_failed) begin
        failed_q <= 1'b1;
        error_q  <= 1'b1;
      end

      if (start) begin
        settle_q <= SettleWidth'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
    end
  end

  // Ring configuration, taken at the start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_mode_q <= 1'b0;
      base_q      <= '0;
      size_q      <= pointer_t'(1) << MinRingLog2;
      mask_q      <= (pointer_t'(1) << MinRingLog2) - pointer_t'(1);
    end else if (start) begin
      full_mode_q <= cfg_i.full_mode;
      base_q      <= cfg_i.ring_base & ~AXI_ADDR_WIDTH'(mask_d);
      size_q      <= size_d;
      mask_q      <= mask_d;
    end
  end

  // Room in the ring, one stage per wide add
  pointer_t issue_q;
  pointer_t head_q;
  pointer_t limit_q;
  pointer_t room_bytes;
  pointer_t room_bytes_q;
  beats_t   room_beats_q;
  logic     room_ok_q;

  assign room_bytes = limit_q - issue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q      <= '0;
      room_bytes_q <= '0;
      room_beats_q <= '0;
      room_ok_q    <= 1'b0;
    end else begin
      limit_q <= tail_q + size_q;
      room_bytes_q <= room_bytes;
      room_beats_q <= (|room_bytes[31:BlockShift]) ? beats_t'(MaxBeats)
                                                   : beats_t'(room_bytes[BlockShift-1:BeatShift]);
      room_ok_q <= room_bytes_q <= size_q;
    end
  end

  // Tail check. A legal tail trails head by a ring at most, so a larger used count means that
  // software moved tail past head or too far back. The settle cycles after a start cover these
  // two stages.
  pointer_t used_q;
  logic     tail_bad_q;
  logic     tail_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      tail_bad_q   <= 1'b0;
      tail_error_q <= 1'b0;
    end else begin
      used_q     <= head_q - tail_q;
      tail_bad_q <= used_q > size_q;
      if (start) begin
        tail_error_q <= 1'b0;
      end else if (active_q && settle_q == '0 && tail_bad_q) begin
        tail_error_q <= 1'b1;
      end
    end
  end

  // Burst planning
  logic   [PointerWidth-1:0] avail_q;
  logic   [  PointerWidth:0] avail_beats;
  beats_t                    avail_capped;
  beats_t                    block_beats;
  beats_t                    burst_limit;
  beats_t                    burst_beats;
  logic                      burst_ready;
  logic                      crowded;
  logic   [   WaitWidth-1:0] wait_q;
  logic   [PointerWidth-1:0] burst_records;

  assign avail_beats = full_mode_q ? {avail_q, 1'b0} : {1'b0, avail_q};
  assign block_beats = beats_t'(MaxBeats) - beats_t'(issue_q[BlockShift-1:BeatShift]);

  always_comb begin
    avail_capped = (avail_beats > (PointerWidth + 1)'(MaxBeats)) ? beats_t'(MaxBeats)
                                                               : beats_t'(avail_beats);
    burst_limit = (block_beats < room_beats_q) ? block_beats : room_beats_q;
    burst_beats = (burst_limit < avail_capped) ? burst_limit : avail_capped;
    // A full record is two beats and is never split between bursts
    if (full_mode_q) begin
      burst_beats[0] = 1'b0;
    end
  end

  assign burst_records = full_mode_q ? PointerWidth'(burst_beats >> 1) : PointerWidth'(burst_beats);

  // A short burst waits for more records while the staging side still holds some, for MaxWait
  // cycles at most. While half of the bursts are in flight it waits for MaxCrowdedWait cycles, so
  // that records which trickle in one at a time share bursts instead of taking every burst slot.
  assign crowded = outstanding >= burst_ptr_t'(MaxBursts / 2);
  assign burst_ready = avail_capped >= burst_limit || !(pending_i || crowded)
      || (!crowded && wait_q >= WaitWidth'(MaxWait)) || wait_q == WaitWidth'(MaxCrowdedWait);

  assign plan = enable_q && active_q && settle_q == '0 && room_ok_q && !response_failed
      && !m_axi_awvalid_o && outstanding != burst_ptr_t'(MaxBursts) && burst_beats != '0
      && burst_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (plan || avail_q == '0) begin
      wait_q <= '0;
    end else if (wait_q != WaitWidth'(MaxCrowdedWait)) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= '0;
    end else if (start) begin
      avail_q <= stored_i + PointerWidth'(written_i);
    end else begin
      avail_q <= avail_q + PointerWidth'(written_i) - (plan ? burst_records : '0);
    end
  end

  // Write address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_awvalid_o <= 1'b0;
      plan_ptr_q      <= '0;
      issue_q         <= '0;
    end else begin
      if (plan) begin
        m_axi_awvalid_o <= 1'b1;
        plan_ptr_q      <= plan_ptr_q + burst_ptr_t'(1);
      end else if (m_axi_awready_i) begin
        m_axi_awvalid_o <= 1'b0;
      end
      if (start) begin
        issue_q <= '0;
      end else if (plan) begin
        issue_q <= issue_q + (pointer_t'(burst_beats) << BeatShift);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (plan) begin
      m_axi_awaddr_o                                 <= base_q | AXI_ADDR_WIDTH'(issue_q & mask_q);
      m_axi_awlen_o                                  <= 8'(burst_beats - beats_t'(1));
      burst_len_q[plan_ptr_q[BurstPointerWidth-2:0]] <= burst_len_t'(burst_beats - beats_t'(1));
    end
  end

  assign m_axi_awid_o    = '0;
  assign m_axi_awsize_o  = 3'(BeatShift);
  assign m_axi_awburst_o = BurstIncr;

  // Write data channel. The beats go through a register slice whose output register drives the
  // port, so wready only moves the slice and never reaches the FIFO, the burst counters or the
  // beat select.
  logic                          data_pending;
  logic                          data_valid;
  logic                          data_ready;
  logic                          data_load;
  logic                          data_last;
  logic                          second_half_q;
  burst_len_t                    data_count_q;
  logic       [AXI_DATA_WIDTH:0] data_beat;

  assign data_pending = data_ptr_q != plan_ptr_q;
  assign data_valid = data_pending && out_valid_i;
  assign data_load = data_valid && data_ready;
  assign data_last = data_count_q == burst_len_q[data_ptr_q[BurstPointerWidth-2:0]];
  assign data_beat = {data_last, second_half_q ? AXI_DATA_WIDTH'(out_second_i) : out_beat_i};
  assign out_pop_o = data_load && (!full_mode_q || second_half_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_ptr_q    <= '0;
      data_count_q  <= '0;
      second_half_q <= 1'b0;
    end else if (data_load) begin
      second_half_q <= full_mode_q && !second_half_q;
      if (data_last) begin
        data_ptr_q   <= data_ptr_q + burst_ptr_t'(1);
        data_count_q <= '0;
      end else begin
        data_count_q <= data_count_q + burst_len_t'(1);
      end
    end
  end

  aq_skid #(
      .WIDTH(AXI_DATA_WIDTH + 1)
  ) u_w_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (data_valid),
      .in_ready_o (data_ready),
      .in_data_i  (data_beat),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o ({m_axi_wlast_o, m_axi_wdata_o})
  );

  assign m_axi_wstrb_o = '1;

  // Write response channel and head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_ptr_q <= '0;
      head_q         <= '0;
    end else begin
      if (response) begin
        response_ptr_q <= response_ptr_q + burst_ptr_t'(1);
      end
      if (start) begin
        head_q <= '0;
      end else if (advance) begin
        head_q <= head_q + (pointer_t'(response_beats) << BeatShift);
      end
    end
  end

  assign m_axi_bready_o = 1'b1;
  assign release_o = advance;
  assign release_count_o = full_mode_q ? PointerWidth'(response_beats >> 1)
                                       : PointerWidth'(response_beats);
  assign restart_o = start;

  assign head_o = head_q;
  assign error_o = error_q;
  assign tail_error_o = tail_error_q;
  assign busy_o = outstanding != '0;

  // AXI rules
  `AQ_ASSERT_HANDSHAKE(a_aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awaddr_o, m_axi_awlen_o},
                       clk_i, rst_ni)
  `AQ_ASSERT_HANDSHAKE(a_w, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o}, clk_i,
                       rst_ni)
  `AQ_ASSERT_KNOWN(a_awvalid_known, m_axi_awvalid_o, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_wvalid_known, m_axi_wvalid_o, clk_i, rst_ni)
  `AQ_ASSERT(a_aw_known, m_axi_awvalid_o |-> !$isunknown({m_axi_awaddr_o, m_axi_awlen_o}), clk_i,
             rst_ni)
  `AQ_ASSERT(a_w_known, m_axi_wvalid_o |-> !$isunknown({m_axi_wdata_o, m_axi_wlast_o}), clk_i,
             rst_ni)
  `AQ_ASSERT(a_b_known, !$isunknown(m_axi_bvalid_i) && (m_axi_bvalid_i -> !$isunknown
             ({m_axi_bid_i, m_axi_bresp_i})), clk_i, rst_ni)
`ifdef AQ_ASSERTIONS_ON
  beats_t aw_block_end;

  assign aw_block_end = beats_t'(m_axi_awaddr_o[BlockShift-1:BeatShift]) + beats_t'(m_axi_awlen_o);

  `AQ_ASSERT(a_aw_in_block, m_axi_awvalid_o |-> aw_block_end < beats_t'(MaxBeats), clk_i, rst_ni)
`endif
  `AQ_ASSERT(a_aw_in_ring,
             m_axi_awvalid_o |-> (m_axi_awaddr_o & ~AXI_ADDR_WIDTH'(mask_q)) == base_q, clk_i,
             rst_ni)
  `AQ_ASSERT(a_aw_full_even, m_axi_awvalid_o && full_mode_q |-> m_axi_awlen_o[0], clk_i, rst_ni)
  // The response on the port belongs to the burst after the one whose response is registered
  `AQ_ASSERT(
      a_b_outstanding,
      m_axi_bvalid_i |-> data_ptr_q != burst_ptr_t'(response_ptr_q + burst_ptr_t'(response_q)),
      clk_i, rst_ni)
  `AQ_ASSERT(a_b_id, m_axi_bvalid_i |-> m_axi_bid_i == '0, clk_i, rst_ni)

  // Bookkeeping invariants
  `AQ_ASSERT(a_outstanding_bound, outstanding <= burst_ptr_t'(MaxBursts), clk_i, rst_ni)
  `AQ_ASSERT(a_data_between, burst_ptr_t'(data_ptr_q - response_ptr_q) <= outstanding, clk_i,
             rst_ni)
  `AQ_ASSERT(a_avail_bound, avail_q <= stored_i, clk_i, rst_ni)
  `AQ_ASSERT(a_head_only_okay, head_q != $past(head_q) |-> $past(advance) || $past(start), clk_i,
             rst_ni)
  `AQ_ASSERT(a_head_behind_issue,
             pointer_t'(issue_q - head_q) <= pointer_t'(MaxBursts) << BlockShift, clk_i, rst_ni)
  `AQ_ASSERT(a_no_plan_after_failure, failed_q |-> !plan, clk_i, rst_ni)
  `AQ_ASSERT(a_pop_valid, out_pop_o |-> out_valid_i, clk_i, rst_ni)

  `AQ_COVER(c_outstanding_four, outstanding >= burst_ptr_t'(4), clk_i, rst_ni)
  `AQ_COVER(c_full_burst, plan && burst_beats == beats_t'(MaxBeats), clk_i, rst_ni)
  `AQ_COVER(c_ring_full, active_q && room_beats_q == '0 && avail_q != '0, clk_i, rst_ni)

endmodule
