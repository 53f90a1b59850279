// Host layout of a record, the first beat and the stored part of the second

`include "aq_assert.svh"

module aq_stream_format
  import aq_pkg::*;
(
    input  record_desc_t                                  record_i,
    input  logic         [                 SEQ_WIDTH-1:0] sequence_i,
    output logic         [            AXI_DATA_WIDTH-1:0] beat_o,
    output logic         [2*IQ_WIDTH+LRU_COUNT_WIDTH-1:0] second_o,
    output logic                                          shelved_o,
    output logic         [           TRACK_EPOCH_WIDTH:0] track_o
);

  logic [31:0] word0;
  logic [31:0] word1;
  logic [31:0] word2;
  logic [31:0] word3;

  assign word0 = {record_i.heralded, record_i.causes, sequence_i};
  assign word1 = record_i.shot;
  assign word2 = record_i.timestamp[31:0];
  assign word3 = {
    record_i.discard,
    record_i.leakage_seen,
    record_i.attempts,
    record_i.herald_state,
    record_i.state,
    record_i.kind,
    record_i.qubit,
    record_i.timestamp[47:32]
  };

  assign beat_o = {word3, word2, word1, word0};

  // Beat 1 is these three with zeros in between and above, so the LRU count lands in word 2 [3:0],
  // the shelved bit in word 2 [4], the epoch and alarm in word 2 [16:8] and every reserved bit of
  // words 2 and 3 is 0. The record FIFO stores them apart and puts beat 1 together on its way out.
  assign second_o = {record_i.lru_count, record_i.q, record_i.i};
  assign shelved_o = record_i.shelved;
  assign track_o = {record_i.track_alarm, record_i.epoch};

  `AQ_STATIC_ASSERT(s_word0_fits, SEQ_WIDTH + CAUSE_WIDTH + 1 == 32)
  `AQ_STATIC_ASSERT(s_word3_fits, TIME_WIDTH == 48 && QUBIT_ID_WIDTH == 4 && ATTEMPT_WIDTH == 4)
  `AQ_STATIC_ASSERT(s_beat_width, AXI_DATA_WIDTH == 128 && IQ_WIDTH == 32)
  `AQ_STATIC_ASSERT(s_lru_field, LRU_COUNT_WIDTH == 4)
  `AQ_STATIC_ASSERT(s_track_field,
                    TRACK_EPOCH_WIDTH == 8 && RECORD_SECOND_WIDTH == 2 * IQ_WIDTH + 17)

endmodule
