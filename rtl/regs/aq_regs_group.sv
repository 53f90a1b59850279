// Per-group commands, watchdog limits and halt status

`include "aq_assert.svh"

module aq_regs_group
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned NUM_GROUPS = 16
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    // register bus
    input  logic                                             wr_decode_i,
    input  reg_access_t                                      wr_decode_access_i,
    input  logic                                             wr_valid_i,
    input  reg_data_t                                        wr_data_i,
    output logic                                             wr_refuse_o,
    input  logic                                             rd_sample_i,
    input  reg_access_t                                      rd_sample_access_i,
    output reg_data_t                                        rd_word_o,
    // commands and limits
    output logic        [NUM_GROUPS-1:0]                     run_cmd_o,
    output logic        [NUM_GROUPS-1:0]                     stop_cmd_o,
    output logic        [NUM_GROUPS-1:0]                     restart_cmd_o,
    output logic        [NUM_GROUPS-1:0][WATCHDOG_WIDTH-1:0] watchdog_o,
    // status
    input  logic        [NUM_GROUPS-1:0]                     halted_i,
    input  halt_cause_e [NUM_GROUPS-1:0]                     halt_cause_i,
    input  qubit_id_t   [NUM_GROUPS-1:0]                     halt_lane_i,
    input  pc_t         [NUM_GROUPS-1:0]                     halt_pc_i
);

  localparam int unsigned GroupIndexWidth = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  // Write decode, registered in the decode cycle so that the execute cycle only gates it
  logic [NUM_GROUPS-1:0] cmd_select_q;
  logic [NUM_GROUPS-1:0] watchdog_select_q;
  logic write_cmd;
  logic [2:0] command;
  logic unused_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_select_q <= '0;
      watchdog_select_q <= '0;
    end else if (wr_decode_i) begin
      for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
        cmd_select_q[g] <= (wr_decode_access_i.region == REGION_GROUP) &&
            (wr_decode_access_i.index == qubit_id_t'(g)) &&
            (wr_decode_access_i.offset == GROUP_CMD);
        watchdog_select_q[g] <= (wr_decode_access_i.region == REGION_GROUP) &&
            (wr_decode_access_i.index == qubit_id_t'(g)) &&
            (wr_decode_access_i.offset == GROUP_WATCHDOG);
      end
    end
  end

  assign write_cmd = wr_valid_i && (|cmd_select_q);
  assign command = wr_data_i[GROUP_CMD_RESTART:GROUP_CMD_RUN];
  assign unused_data = ^wr_data_i[REG_DATA_WIDTH-1:WATCHDOG_WIDTH];

  // Commands conflict with each other, so a write must name at most one
  assign wr_refuse_o = write_cmd && !$onehot0(command);

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic issue;

    assign issue = wr_valid_i && cmd_select_q[g] && !wr_refuse_o;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_cmd_o[g] <= 1'b0;
        stop_cmd_o[g] <= 1'b0;
        restart_cmd_o[g] <= 1'b0;
        watchdog_o[g] <= '0;
      end else begin
        run_cmd_o[g] <= issue && command[GROUP_CMD_RUN];
        stop_cmd_o[g] <= issue && command[GROUP_CMD_STOP];
        restart_cmd_o[g] <= issue && command[GROUP_CMD_RESTART];
        if (wr_valid_i && watchdog_select_q[g]) begin
          watchdog_o[g] <= wr_data_i[WATCHDOG_WIDTH-1:0];
        end
      end
    end

    `AQ_ASSERT_ONEHOT0(a_command_onehot, {run_cmd_o[g], stop_cmd_o[g], restart_cmd_o[g]}, clk_i,
                       rst_ni)
  end

  // Read sample
  reg_data_t read_value;
  reg_data_t rd_word_q;
  logic [GroupIndexWidth-1:0] read_group;

  // Decode has already refused groups this build does not have
  assign read_group = rd_sample_access_i.index[GroupIndexWidth-1:0];

  always_comb begin
    read_value = '0;
    unique case (rd_sample_access_i.offset)
      GROUP_STATUS: begin
        read_value[0] = halted_i[read_group];
        read_value[GROUP_STATUS_CAUSE_LSB+:3] = halt_cause_i[read_group];
        read_value[GROUP_STATUS_LANE_LSB+:QUBIT_ID_WIDTH] = halt_lane_i[read_group];
        read_value[STATUS_PC_LSB+:PC_WIDTH] = halt_pc_i[read_group];
      end
      GROUP_WATCHDOG: read_value = reg_data_t'(watchdog_o[read_group]);
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rd_sample_i && (rd_sample_access_i.region == REGION_GROUP)) begin
      rd_word_q <= read_value;
    end
  end

  assign rd_word_o = rd_word_q;

  `AQ_ASSERT_ONEHOT0(a_one_select, {cmd_select_q, watchdog_select_q}, clk_i, rst_ni)
  `AQ_ASSERT_ONEHOT0(a_one_group_commanded, run_cmd_o | stop_cmd_o | restart_cmd_o, clk_i, rst_ni)
  `AQ_ASSERT(
      a_command_pulse,
      |(run_cmd_o | stop_cmd_o | restart_cmd_o) |=> !(|(run_cmd_o | stop_cmd_o | restart_cmd_o)),
      clk_i, rst_ni)

endmodule
