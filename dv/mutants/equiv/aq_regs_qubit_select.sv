// Qubit registers with the read select stage of the register block behind them

module aq_regs_qubit_select
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned INDEX = 0,
    parameter int unsigned NUM_GROUPS = 16
) (
    input  logic           clk_i,
    // verilator lint_off SYNCASYNCNET // the module's assertions read the reset in disable iff
    input  logic           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic           wr_decode_i,
    input  reg_access_t    wr_decode_access_i,
    input  logic           wr_valid_i,
    input  reg_data_t      wr_data_i,
    input  reg_data_t      wr_data_plus_one_i,
    output logic           wr_refuse_o,
    input  logic           rd_sample_i,
    input  reg_access_t    rd_sample_access_i,
    output reg_data_t      select_word_o,
    output qubit_cfg_t     cfg_o,
    output logic           reload_o,
    input  logic           idle_i,
    input  logic           shot_start_i,
    input  shot_t          shot_i,
    input  counter_event_t counter_event_i,
    input  cause_t         cause_event_i,
    input  logic           drop_i,
    input  logic           track_alarm_i,
    input  track_status_t  track_status_i,
    input  logic           lane_running_i,
    input  logic           lane_halted_i,
    input  pc_t            lane_pc_i,
    output logic           error_any_o
);

  reg_data_t rd_word;

  aq_regs_qubit #(
      .INDEX     (INDEX),
      .NUM_GROUPS(NUM_GROUPS)
  ) u_qubit (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_decode_i       (wr_decode_i),
      .wr_decode_access_i(wr_decode_access_i),
      .wr_valid_i        (wr_valid_i),
      .wr_data_i         (wr_data_i),
      .wr_data_plus_one_i(wr_data_plus_one_i),
      .wr_refuse_o       (wr_refuse_o),
      .rd_sample_i       (rd_sample_i),
      .rd_sample_access_i(rd_sample_access_i),
      .rd_word_o         (rd_word),
      .cfg_o             (cfg_o),
      .reload_o          (reload_o),
      .idle_i            (idle_i),
      .shot_start_i      (shot_start_i),
      .shot_i            (shot_i),
      .counter_event_i   (counter_event_i),
      .cause_event_i     (cause_event_i),
      .drop_i            (drop_i),
      .track_alarm_i     (track_alarm_i),
      .track_status_i    (track_status_i),
      .lane_running_i    (lane_running_i),
      .lane_halted_i     (lane_halted_i),
      .lane_pc_i         (lane_pc_i),
      .error_any_o       (error_any_o)
  );

  // Select stage: the cycle after the sample, with the sampled access
  logic      select_q;
  qubit_id_t select_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= 1'b0;
    end else begin
      select_q <= rd_sample_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_sample_i) begin
      select_index_q <= rd_sample_access_i.index;
    end
    if (select_q && 32'(select_index_q) == INDEX) begin
      select_word_o <= rd_word;
    end
  end

endmodule
