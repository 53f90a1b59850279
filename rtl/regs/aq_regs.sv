// Host register block of Autun-QCU.
//
// An AXI4-Lite front end turns every access into one decoded transaction. Writes are executed on
// a single-cycle bus that the global, per-qubit, per-group, feedforward, trace and RAM window
// blocks all watch, and any block may refuse the write it owns. Reads run through a fixed pipeline: each
// block samples its own word one cycle after issue, we pick the qubit or group and the block in
// the next cycle, and the front end registers the response in the cycle after that. Event and
// status inputs are registered on entry.

`include "aq_assert.svh"

module aq_regs
  import aq_pkg::*;
  import aq_reg_pkg::*;
#(
    parameter int unsigned NUM_FEEDLINES = 2,
    parameter int unsigned QUBITS_PER_FEEDLINE = 8,
    localparam int unsigned NumQubits = NUM_FEEDLINES * QUBITS_PER_FEEDLINE,
    localparam int unsigned NumGroups = NumQubits
) (
    input  logic                                                      clk_i,
    // verilator lint_off SYNCASYNCNET // assertions read the reset in disable iff
    input  logic                                                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // AXI4-Lite slave
    input  logic                                                      s_axil_awvalid_i,
    output logic                                                      s_axil_awready_o,
    input  logic           [  REG_ADDR_WIDTH-1:0]                     s_axil_awaddr_i,
    input  logic                                                      s_axil_wvalid_i,
    output logic                                                      s_axil_wready_o,
    input  logic           [  REG_DATA_WIDTH-1:0]                     s_axil_wdata_i,
    input  logic           [REG_DATA_WIDTH/8-1:0]                     s_axil_wstrb_i,
    output logic                                                      s_axil_bvalid_o,
    input  logic                                                      s_axil_bready_i,
    output logic           [                 1:0]                     s_axil_bresp_o,
    input  logic                                                      s_axil_arvalid_i,
    output logic                                                      s_axil_arready_o,
    input  logic           [  REG_ADDR_WIDTH-1:0]                     s_axil_araddr_i,
    output logic                                                      s_axil_rvalid_o,
    input  logic                                                      s_axil_rready_i,
    output logic           [  REG_DATA_WIDTH-1:0]                     s_axil_rdata_o,
    output logic           [                 1:0]                     s_axil_rresp_o,
    output logic                                                      irq_o,
    // active configuration
    output qubit_cfg_t     [       NumQubits-1:0]                     qubit_cfg_o,
    output logic           [       NumQubits-1:0]                     reload_o,
    output logic           [   NUM_FEEDLINES-1:0][ROTATION_WIDTH-1:0] rotation_o,
    output timebase_cfg_t                                             timebase_cfg_o,
    output timebase_cmd_t                                             timebase_cmd_o,
    output stream_cfg_t                                               stream_cfg_o,
    // decoder port
    output decoder_cfg_t                                              decoder_cfg_o,
    output logic           [DECODER_SEQ_WIDTH-1:0]                    dec_seq_value_o,
    output logic                                                      dec_seq_load_o,
    input  logic           [DECODER_SEQ_WIDTH-1:0]                    dec_seq_i,
    input  logic           [                  7:0]                    dec_drop_count_i,
    input  logic           [                  1:0]                    dec_status_i,
    // group commands and watchdogs
    output logic           [       NumGroups-1:0]                     run_cmd_o,
    output logic           [       NumGroups-1:0]                     stop_cmd_o,
    output logic           [       NumGroups-1:0]                     restart_cmd_o,
    output logic           [       NumGroups-1:0][              23:0] watchdog_o,
    // shadow apply at shot start, or at once while idle
    input  logic           [       NumQubits-1:0]                     qubit_idle_i,
    input  logic           [       NumQubits-1:0]                     shot_start_i,
    input  shot_t          [       NumQubits-1:0]                     shot_i,
    // instruction RAM windows
    output logic           [       NumQubits-1:0]                     instr_req_o,
    output logic                                                      instr_we_o,
    output pc_t                                                       instr_addr_o,
    output logic           [     INSTR_WIDTH-1:0]                     instr_wdata_o,
    input  logic           [       NumQubits-1:0][   INSTR_WIDTH-1:0] instr_rdata_i,
    input  logic           [       NumQubits-1:0]                     instr_error_i,
    // kernel RAM windows
    output logic           [       NumQubits-1:0]                     kernel_req_o,
    output logic                                                      kernel_we_o,
    output kernel_addr_t                                              kernel_addr_o,
    output kernel_word_t                                              kernel_wdata_o,
    input  kernel_word_t   [       NumQubits-1:0]                     kernel_rdata_i,
    // feedforward tables and their entry RAMs
    output ff_table_cfg_t  [       FF_TABLES-1:0]                     ff_cfg_o,
    output logic           [       FF_TABLES-1:0]                     ff_req_o,
    output logic                                                      ff_we_o,
    output ff_syndrome_t                                              ff_addr_o,
    output ff_entry_t                                                 ff_wdata_o,
    input  ff_entry_t      [       FF_TABLES-1:0]                     ff_rdata_i,
    input  logic           [       FF_TABLES-1:0]                     ff_open_i,
    // events and status
    input  counter_event_t [       NumQubits-1:0]                     counter_event_i,
    input  cause_t         [       NumQubits-1:0]                     cause_event_i,
    input  logic                                                      drop_i,
    input  qubit_id_t                                                 drop_qubit_i,
    input  logic           [                31:0]                     stream_head_i,
    input  logic                                                      stream_error_i,
    input  logic                                                      stream_busy_i,
    input  logic                                                      tail_error_i,
    input  logic           [       NumGroups-1:0]                     group_halted_i,
    input  halt_cause_e    [       NumGroups-1:0]                     group_halt_cause_i,
    input  qubit_id_t      [       NumGroups-1:0]                     group_halt_lane_i,
    input  pc_t            [       NumGroups-1:0]                     group_halt_pc_i,
    input  logic           [       NumQubits-1:0]                     lane_running_i,
    input  logic           [       NumQubits-1:0]                     lane_halted_i,
    input  pc_t            [       NumQubits-1:0]                     lane_pc_i,
    input  time_t                                                     now_i,
    input  shot_t                                                     shot_number_i,
    input  logic                                                      timebase_running_i,
    input  logic                                                      timebase_done_i,
    // trace averaging
    output trace_cfg_t                                                trace_cfg_o,
    input  trace_status_t                                             trace_status_i,
    output logic                                                      trace_req_o,
    output logic           [TRACE_ADDR_WIDTH-1:0]                     trace_addr_o,
    input  logic           [ TRACE_SUM_WIDTH-1:0]                     trace_rdata_i,
    input  logic                                                      trace_error_i,
    // centroid tracking
    input  logic           [       NumQubits-1:0]                     track_alarm_i,
    input  track_status_t  [       NumQubits-1:0]                     track_status_i,
    output logic                                                      track_snap_o,
    output qubit_id_t                                                 track_snap_qubit_o,
    input  track_snap_t                                               track_snap_i
);

  localparam int unsigned IndexWidth = (NumQubits > 1) ? $clog2(NumQubits) : 1;

  // Front end
  logic wr_decode;
  reg_access_t wr_decode_access;
  logic wr_valid;
  reg_access_t wr_access;
  reg_data_t wr_data;
  reg_data_t wr_data_plus_one;
  logic wr_refuse;
  logic rd_issue;
  reg_access_t rd_issue_access;
  logic rd_sample;
  reg_access_t rd_sample_access;
  logic rd_select;
  reg_access_t rd_select_access;
  region_e rd_final_region;
  reg_data_t rd_data;
  logic rd_refuse;
  logic wr_defer;
  logic wr_late_valid;
  logic wr_late_refuse;

  aq_regs_axi #(
      .NUM_QUBITS(NumQubits)
  ) u_axi (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axil_awvalid_i  (s_axil_awvalid_i),
      .s_axil_awready_o  (s_axil_awready_o),
      .s_axil_awaddr_i   (s_axil_awaddr_i),
      .s_axil_wvalid_i   (s_axil_wvalid_i),
      .s_axil_wready_o   (s_axil_wready_o),
      .s_axil_wdata_i    (s_axil_wdata_i),
      .s_axil_wstrb_i    (s_axil_wstrb_i),
      .s_axil_bvalid_o   (s_axil_bvalid_o),
      .s_axil_bready_i   (s_axil_bready_i),
      .s_axil_bresp_o    (s_axil_bresp_o),
      .s_axil_arvalid_i  (s_axil_arvalid_i),
      .s_axil_arready_o  (s_axil_arready_o),
      .s_axil_araddr_i   (s_axil_araddr_i),
      .s_axil_rvalid_o   (s_axil_rvalid_o),
      .s_axil_rready_i   (s_axil_rready_i),
      .s_axil_rdata_o    (s_axil_rdata_o),
      .s_axil_rresp_o    (s_axil_rresp_o),
      .wr_decode_o       (wr_decode),
      .wr_decode_access_o(wr_decode_access),
      .wr_valid_o        (wr_valid),
      .wr_access_o       (wr_access),
      .wr_data_o         (wr_data),
      .wr_refuse_i       (wr_refuse),
      .wr_defer_i        (wr_defer),
      .wr_late_valid_i   (wr_late_valid),
      .wr_late_refuse_i  (wr_late_refuse),
      .rd_issue_o        (rd_issue),
      .rd_issue_access_o (rd_issue_access),
      .rd_sample_o       (rd_sample),
      .rd_sample_access_o(rd_sample_access),
      .rd_select_o       (rd_select),
      .rd_select_access_o(rd_select_access),
      .rd_final_region_o (rd_final_region),
      .rd_data_i         (rd_data),
      .rd_refuse_i       (rd_refuse)
  );

  assign wr_data_plus_one = saturating_increment(wr_data);

  // Event and status inputs, registered on entry. The shot number is kept from the shot start,
  // where the lane drives it.
  counter_event_t [NumQubits-1:0] counter_event_q;
  cause_t [NumQubits-1:0] cause_event_q;
  logic [NumQubits-1:0] track_alarm_q;
  logic drop_q;
  qubit_id_t drop_qubit_q;
  logic [7:0] dec_drop_count_q;
  logic [NumQubits-1:0] shot_start_q;
  shot_t [NumQubits-1:0] shot_q;
  logic [NumQubits-1:0] idle_q;
  logic [NumGroups-1:0] group_halted_q;
  logic stream_error_q;
  logic stream_busy_q;
  logic tail_error_q;
  logic timebase_running_q;
  logic timebase_done_q;
  logic trace_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_event_q <= '0;
      cause_event_q <= '0;
      track_alarm_q <= '0;
      drop_q <= 1'b0;
      drop_qubit_q <= '0;
      dec_drop_count_q <= '0;
      shot_start_q <= '0;
      shot_q <= '0;
      idle_q <= '0;
      group_halted_q <= '0;
      stream_error_q <= 1'b0;
      stream_busy_q <= 1'b0;
      tail_error_q <= 1'b0;
      timebase_running_q <= 1'b0;
      timebase_done_q <= 1'b0;
      trace_done_q <= 1'b0;
    end else begin
      counter_event_q <= counter_event_i;
      cause_event_q <= cause_event_i;
      track_alarm_q <= track_alarm_i;
      drop_q <= drop_i;
      drop_qubit_q <= drop_qubit_i;
      dec_drop_count_q <= dec_drop_count_i;
      shot_start_q <= shot_start_i;
      for (int unsigned q = 0; q < NumQubits; q++) begin
        if (shot_start_i[q]) begin
          shot_q[q] <= shot_i[q];
        end
      end
      idle_q <= qubit_idle_i;
      group_halted_q <= group_halted_i;
      stream_error_q <= stream_error_i;
      stream_busy_q <= stream_busy_i;
      tail_error_q <= tail_error_i;
      timebase_running_q <= timebase_running_i;
      timebase_done_q <= timebase_done_i;
      trace_done_q <= trace_status_i.done;
    end
  end

  // Global block
  logic global_refuse;
  reg_data_t global_word;
  logic [NumQubits-1:0] error_qubit;

  aq_regs_global #(
      .NUM_FEEDLINES      (NUM_FEEDLINES),
      .QUBITS_PER_FEEDLINE(QUBITS_PER_FEEDLINE)
  ) u_global (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_decode_i       (wr_decode),
      .wr_decode_access_i(wr_decode_access),
      .wr_valid_i        (wr_valid),
      .wr_data_i         (wr_data),
      .wr_data_plus_one_i(wr_data_plus_one),
      .wr_refuse_o       (global_refuse),
      .rd_issue_i        (rd_issue),
      .rd_issue_access_i (rd_issue_access),
      .rd_sample_i       (rd_sample),
      .rd_sample_access_i(rd_sample_access),
      .rd_word_o         (global_word),
      .rotation_o        (rotation_o),
      .timebase_cfg_o    (timebase_cfg_o),
      .timebase_cmd_o    (timebase_cmd_o),
      .stream_cfg_o      (stream_cfg_o),
      .decoder_cfg_o     (decoder_cfg_o),
      .dec_seq_load_o    (dec_seq_load_o),
      .dec_seq_value_o   (dec_seq_value_o),
      .cause_event_i     (cause_event_q),
      .drop_i            (drop_q),
      .track_alarm_i     (track_alarm_q),
      .error_qubit_i     (error_qubit),
      .stream_head_i     (stream_head_i),
      .stream_error_i    (stream_error_q),
      .stream_busy_i     (stream_busy_q),
      .tail_error_i      (tail_error_q),
      .dec_seq_i         (dec_seq_i),
      .dec_drop_count_i  (dec_drop_count_q),
      .dec_status_i      (dec_status_i),
      .group_halted_i    (group_halted_q),
      .qubit_idle_i      (qubit_idle_i),
      .now_i             (now_i),
      .shot_number_i     (shot_number_i),
      .timebase_running_i(timebase_running_q),
      .timebase_done_i   (timebase_done_q),
      .trace_done_i      (trace_done_q),
      .irq_o             (irq_o),
      .track_snap_o      (track_snap_o),
      .track_snap_qubit_o(track_snap_qubit_o),
      .track_snap_i      (track_snap_i)
  );

  // Per-qubit blocks
  logic [NumQubits-1:0] qubit_refuse;
  reg_data_t [NumQubits-1:0] qubit_word;

  for (genvar q = 0; q < NumQubits; q++) begin : g_qubit
    logic drop_hit;

    assign drop_hit = drop_q && (drop_qubit_q == qubit_id_t'(q));

    aq_regs_qubit #(
        .INDEX     (q),
        .NUM_GROUPS(NumGroups)
    ) u_qubit (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .wr_decode_i       (wr_decode),
        .wr_decode_access_i(wr_decode_access),
        .wr_valid_i        (wr_valid),
        .wr_data_i         (wr_data),
        .wr_data_plus_one_i(wr_data_plus_one),
        .wr_refuse_o       (qubit_refuse[q]),
        .rd_sample_i       (rd_sample),
        .rd_sample_access_i(rd_sample_access),
        .rd_word_o         (qubit_word[q]),
        .cfg_o             (qubit_cfg_o[q]),
        .reload_o          (reload_o[q]),
        .idle_i            (idle_q[q]),
        .shot_start_i      (shot_start_q[q]),
        .shot_i            (shot_q[q]),
        .counter_event_i   (counter_event_q[q]),
        .cause_event_i     (cause_event_q[q]),
        .drop_i            (drop_hit),
        .track_alarm_i     (track_alarm_q[q]),
        .track_status_i    (track_status_i[q]),
        .lane_running_i    (lane_running_i[q]),
        .lane_halted_i     (lane_halted_i[q]),
        .lane_pc_i         (lane_pc_i[q]),
        .error_any_o       (error_qubit[q])
    );
  end

  // Group block
  logic group_refuse;
  reg_data_t group_word;

  aq_regs_group #(
      .NUM_GROUPS(NumGroups)
  ) u_group (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_decode_i       (wr_decode),
      .wr_decode_access_i(wr_decode_access),
      .wr_valid_i        (wr_valid),
      .wr_data_i         (wr_data),
      .wr_refuse_o       (group_refuse),
      .rd_sample_i       (rd_sample),
      .rd_sample_access_i(rd_sample_access),
      .rd_word_o         (group_word),
      .run_cmd_o         (run_cmd_o),
      .stop_cmd_o        (stop_cmd_o),
      .restart_cmd_o     (restart_cmd_o),
      .watchdog_o        (watchdog_o),
      .halted_i          (group_halted_i),
      .halt_cause_i      (group_halt_cause_i),
      .halt_lane_i       (group_halt_lane_i),
      .halt_pc_i         (group_halt_pc_i)
  );

  // RAM windows
  logic ram_refuse;
  reg_data_t ram_word;
  logic ram_read_refuse;

  aq_regs_ram #(
      .NUM_QUBITS(NumQubits)
  ) u_ram (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .wr_valid_i       (wr_valid),
      .wr_access_i      (wr_access),
      .wr_data_i        (wr_data),
      .wr_refuse_o      (ram_refuse),
      .wr_defer_o       (wr_defer),
      .wr_late_valid_o  (wr_late_valid),
      .wr_late_refuse_o (wr_late_refuse),
      .rd_issue_i       (rd_issue),
      .rd_issue_access_i(rd_issue_access),
      .rd_word_o        (ram_word),
      .rd_refuse_o      (ram_read_refuse),
      .qubit_idle_i     (qubit_idle_i),
      .instr_req_o      (instr_req_o),
      .instr_we_o       (instr_we_o),
      .instr_addr_o     (instr_addr_o),
      .instr_wdata_o    (instr_wdata_o),
      .instr_rdata_i    (instr_rdata_i),
      .instr_error_i    (instr_error_i),
      .kernel_req_o     (kernel_req_o),
      .kernel_we_o      (kernel_we_o),
      .kernel_addr_o    (kernel_addr_o),
      .kernel_wdata_o   (kernel_wdata_o),
      .kernel_rdata_i   (kernel_rdata_i)
  );

  // Feedforward tables
  logic ff_refuse;
  reg_data_t ff_word;
  reg_data_t ff_entry_word;
  logic ff_read_refuse;

  aq_regs_ff u_ff (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_decode_i       (wr_decode),
      .wr_decode_access_i(wr_decode_access),
      .wr_valid_i        (wr_valid),
      .wr_access_i       (wr_access),
      .wr_data_i         (wr_data),
      .wr_refuse_o       (ff_refuse),
      .rd_issue_i        (rd_issue),
      .rd_issue_access_i (rd_issue_access),
      .rd_sample_i       (rd_sample),
      .rd_sample_access_i(rd_sample_access),
      .rd_word_o         (ff_word),
      .rd_entry_o        (ff_entry_word),
      .rd_refuse_o       (ff_read_refuse),
      .cfg_o             (ff_cfg_o),
      .open_i            (ff_open_i),
      .req_o             (ff_req_o),
      .we_o              (ff_we_o),
      .addr_o            (ff_addr_o),
      .wdata_o           (ff_wdata_o),
      .rdata_i           (ff_rdata_i)
  );

  // Trace averaging
  logic trace_refuse;
  reg_data_t trace_word;
  reg_data_t trace_window_word;
  logic trace_read_refuse;

  aq_regs_trace #(
      .NUM_QUBITS(NumQubits)
  ) u_trace_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .wr_decode_i       (wr_decode),
      .wr_decode_access_i(wr_decode_access),
      .wr_valid_i        (wr_valid),
      .wr_data_i         (wr_data),
      .wr_refuse_o       (trace_refuse),
      .rd_issue_i        (rd_issue),
      .rd_issue_access_i (rd_issue_access),
      .rd_sample_i       (rd_sample),
      .rd_sample_access_i(rd_sample_access),
      .rd_word_o         (trace_word),
      .rd_window_o       (trace_window_word),
      .rd_refuse_o       (trace_read_refuse),
      .cfg_o             (trace_cfg_o),
      .status_i          (trace_status_i),
      .host_req_o        (trace_req_o),
      .host_addr_o       (trace_addr_o),
      .host_rdata_i      (trace_rdata_i),
      .host_error_i      (trace_error_i)
  );

  assign wr_refuse = global_refuse || (|qubit_refuse) || group_refuse || ram_refuse || ff_refuse ||
                     trace_refuse;

  // Read select: qubit or group word, then block
  reg_data_t select_word_q;
  logic [IndexWidth-1:0] select_index;
  logic select_trace;

  assign select_index = rd_select_access.index[IndexWidth-1:0];
  assign select_trace = trace_mapped(rd_select_access.offset);

  always_ff @(posedge clk_i) begin
    if (rd_select) begin
      unique case (rd_select_access.region)
        REGION_GLOBAL: select_word_q <= select_trace ? trace_word : global_word;
        REGION_TRACK: select_word_q <= global_word;
        REGION_QCFG, REGION_COUNTER, REGION_QSTATUS: select_word_q <= qubit_word[select_index];
        REGION_GROUP: select_word_q <= group_word;
        REGION_FF: select_word_q <= ff_word;
        default: select_word_q <= '0;
      endcase
    end
  end

  // Window words come straight from their return registers
  always_comb begin
    rd_data   = select_word_q;
    rd_refuse = 1'b0;
    unique case (rd_final_region)
      REGION_INSTR, REGION_KERNEL: begin
        rd_data   = ram_word;
        rd_refuse = ram_read_refuse;
      end
      REGION_FF_ENTRY: begin
        rd_data   = ff_entry_word;
        rd_refuse = ff_read_refuse;
      end
      REGION_FF: rd_refuse = ff_read_refuse;
      REGION_TRACE: begin
        rd_data   = trace_window_word;
        rd_refuse = trace_read_refuse;
      end
      default:   ;
    endcase
  end

  `AQ_STATIC_ASSERT(s_qubit_count, NumQubits >= 1 && NumQubits <= MAX_QUBITS)
  `AQ_ASSERT_ONEHOT0(a_one_refusing_block, {global_refuse, |qubit_refuse, group_refuse, ram_refuse,
                                            ff_refuse, trace_refuse}, clk_i, rst_ni)
  `AQ_ASSERT(a_refuse_only_on_write, wr_refuse |-> wr_valid, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_cmd_known, {run_cmd_o, stop_cmd_o, restart_cmd_o, timebase_cmd_o}, clk_i,
                   rst_ni)

endmodule
