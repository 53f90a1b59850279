// Fixed latency of lane triggers and feedforward corrections through the lookup tables

`include "aq_assert.svh"

module fv_feedforward
  import aq_pkg::*;
#(
    parameter int unsigned NUM_QUBITS = 4
) (
    input logic clk_i,
    // results at the feedback network's input
    input logic [NUM_QUBITS-1:0] result_valid_i,
    input qstate_e [NUM_QUBITS-1:0] result_state_i,
    input logic [NUM_QUBITS-1:0] result_adc_i,
    input logic [NUM_QUBITS-1:0] result_herald_i,
    input logic [NUM_QUBITS-1:0][MEAS_INDEX_WIDTH-1:0] result_index_i,
    // lanes
    input shot_t [NUM_QUBITS-1:0] shot_i,
    input logic [NUM_QUBITS-1:0] clear_i,
    input logic [NUM_QUBITS-1:0] flush_i,
    input logic [NUM_QUBITS-1:0] act_play_i,
    input drive_req_t [NUM_QUBITS-1:0] play_i,
    input logic [NUM_QUBITS-1:0] act_ff_i,
    input ff_table_t [NUM_QUBITS-1:0] ff_table_i,
    input shot_t [NUM_QUBITS-1:0] ff_shot_i,
    input logic [NUM_QUBITS-1:0][MAX_QUBITS-1:0][MEAS_INDEX_WIDTH-1:0] ff_index_i,
    // engine triggers and drive ports
    input logic [NUM_QUBITS-1:0] trig_valid_i,
    input drive_req_t [NUM_QUBITS-1:0] trig_i,
    input logic [NUM_QUBITS-1:0] drive_ready_i,
    // table settings and host access to the entries
    input ff_table_cfg_t [FF_TABLES-1:0] cfg_i,
    input logic [FF_TABLES-1:0] host_req_i,
    input logic host_we_i,
    input ff_syndrome_t host_addr_i,
    input ff_entry_t host_wdata_i,
    // pulse IDs, constant over the run
    input pulse_id_t [NUM_QUBITS-1:0] identity_pulse_i,
    input pulse_id_t [NUM_QUBITS-1:0][FF_PULSES-1:0] ff_pulse_i
);

  // Cycles after the act: the lookup, the trigger from the tables, the port, and the causes of a
  // lookup, which wait until a halt can no longer cancel it
  localparam int unsigned Lookup = LANE_ISSUE_DEPTH;
  localparam int unsigned Read = LANE_ISSUE_DEPTH + 1;
  localparam int unsigned Answer = LANE_ISSUE_DEPTH + FEEDFORWARD_DEPTH;
  localparam int unsigned Port = PLAY_LATENCY;
  localparam int unsigned Cause = PLAY_LATENCY + 1;

  logic rst_ni = 1'b0;

  always_ff @(posedge clk_i) begin
    rst_ni <= 1'b1;
  end

  // Units under proof
  shot_t           [NUM_QUBITS-1:0] lane_shot;
  logic            [NUM_QUBITS-1:0] own_valid;
  result_t         [NUM_QUBITS-1:0] own_result;
  logic            [NUM_QUBITS-1:0] capture_rsp_valid;
  capture_rsp_t    [NUM_QUBITS-1:0] capture_rsp;
  logic            [NUM_QUBITS-1:0] entry_valid;
  feedback_entry_t [NUM_QUBITS-1:0] entry;
  result_t         [NUM_QUBITS-1:0] result;

  always_comb begin
    result = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      lane_shot[q] = shot_i[q];
      result[q].state = result_state_i[q];
      result[q].adc_fault = result_adc_i[q];
      result[q].tag.herald = result_herald_i[q];
      result[q].tag.index = result_index_i[q];
    end
  end

  aq_feedback #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_feedback (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .result_valid_i     (result_valid_i),
      .result_i           (result),
      .flush_i            (flush_i),
      .clear_i            (clear_i),
      .shot_i             (lane_shot),
      .own_valid_o        (own_valid),
      .own_result_o       (own_result),
      .capture_valid_i    ('0),
      .capture_i          ('0),
      .capture_rsp_valid_o(capture_rsp_valid),
      .capture_rsp_o      (capture_rsp),
      .entry_valid_o      (entry_valid),
      .entry_o            (entry)
  );

  // Lane stubs: an act becomes a request LANE_ISSUE_DEPTH later unless a flush meets it
  logic       [NUM_QUBITS-1:0] play_valid_q;
  drive_req_t [NUM_QUBITS-1:0] play_q;
  logic       [NUM_QUBITS-1:0] req_valid_q;
  ff_req_t    [NUM_QUBITS-1:0] req_q;

  `AQ_STATIC_ASSERT(g_issue_depth, LANE_ISSUE_DEPTH == 1)

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      play_valid_q <= '0;
      req_valid_q  <= '0;
    end else begin
      play_valid_q <= act_play_i & ~flush_i;
      req_valid_q  <= act_ff_i & ~flush_i;
    end
    for (int q = 0; q < NUM_QUBITS; q++) begin
      play_q[q] <= play_i[q];
      req_q[q].table_id <= ff_table_i[q];
      req_q[q].shot <= ff_shot_i[q];
      req_q[q].index <= ff_index_i[q];
    end
  end

  logic       [NUM_QUBITS-1:0] ff_valid;
  drive_req_t [NUM_QUBITS-1:0] ff_trig;
  logic       [NUM_QUBITS-1:0] timeout;
  logic       [NUM_QUBITS-1:0] adc;
  logic       [NUM_QUBITS-1:0] ff_busy;
  logic       [ FF_TABLES-1:0] open;
  ff_entry_t  [ FF_TABLES-1:0] host_rdata;

  aq_feedforward #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_feedforward (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .entry_valid_i   (entry_valid),
      .entry_i         (entry),
      .req_valid_i     (req_valid_q),
      .req_i           (req_q),
      .flush_i         (flush_i),
      .identity_pulse_i(identity_pulse_i),
      .ff_pulse_i      (ff_pulse_i),
      .trig_valid_o    (ff_valid),
      .trig_o          (ff_trig),
      .timeout_o       (timeout),
      .adc_o           (adc),
      .busy_o          (ff_busy),
      .open_o          (open),
      .host_req_i      (host_req_i),
      .host_we_i       (host_we_i),
      .host_addr_i     (host_addr_i),
      .host_wdata_i    (host_wdata_i),
      .host_rdata_o    (host_rdata)
  );

  logic      [NUM_QUBITS-1:0] drive_valid;
  pulse_id_t [NUM_QUBITS-1:0] drive_pulse;
  logic      [NUM_QUBITS-1:0] drive_phase_reset;
  logic      [NUM_QUBITS-1:0] drive_fault;
  logic      [NUM_QUBITS-1:0] drive_played;
  logic      [NUM_QUBITS-1:0] drive_busy;

  aq_drive_if #(
      .NUM_QUBITS(NUM_QUBITS)
  ) u_drive (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .play_valid_i       (play_valid_q),
      .play_i             (play_q),
      .ff_valid_i         (ff_valid),
      .ff_i               (ff_trig),
      .trig_valid_i       (trig_valid_i),
      .trig_i             (trig_i),
      .trig_cancel_i      ('0),
      .flush_i            (flush_i),
      .drive_valid_o      (drive_valid),
      .drive_pulse_o      (drive_pulse),
      .drive_phase_reset_o(drive_phase_reset),
      .drive_ready_i      (drive_ready_i),
      .fault_o            (drive_fault),
      .played_o           (drive_played),
      .busy_o             (drive_busy)
  );

  // Entry RAM macros, each keeping one free address
  logic         [FF_TABLES-1:0] ram_ce;
  logic         [FF_TABLES-1:0] ram_we;
  ff_syndrome_t [FF_TABLES-1:0] ram_addr;
  ff_entry_t    [FF_TABLES-1:0] ram_wdata;
  ff_syndrome_t [FF_TABLES-1:0] kept_addr;
  ff_entry_t    [FF_TABLES-1:0] kept_word;

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_macro
    assign ram_ce[t] = u_feedforward.g_table[t].u_entries.g_ram256x32.g_bank[0].u_macro.ce_in;
    assign ram_we[t] = u_feedforward.g_table[t].u_entries.g_ram256x32.g_bank[0].u_macro.we_in;
    assign ram_addr[t] = u_feedforward.g_table[t].u_entries.g_ram256x32.g_bank[0].u_macro.addr_in;
    assign ram_wdata[t] = u_feedforward.g_table[t].u_entries.g_ram256x32.g_bank[0].u_macro.wd_in;
    assign kept_addr[t] =
        u_feedforward.g_table[t].u_entries.g_ram256x32.g_bank[0].u_macro.kept_addr_q;
    assign kept_word[t] =
        u_feedforward.g_table[t].u_entries.g_ram256x32.g_bank[0].u_macro.kept_word_q;
  end

  // Host and settings
  // The register block checks a host access against open_o and hands it to the table two cycles
  // later, and holds the check back while it writes an enable. It writes the mask and the state set
  // only in the cycle after an open check, and the enable at any time, but with six cycles between
  // two writes a table is enabled only once its mask is MaskLead cycles old.
  localparam int unsigned MaskLead = 3;

  ff_table_cfg_t [FF_TABLES-1:0] cfg_q;
  logic [FF_TABLES-1:0] enable_q;
  logic [FF_TABLES-1:0] open_q;
  logic [FF_TABLES-1:0] checked_q;
  logic [FF_TABLES-1:0] enable_checked_q;
  logic [MaskLead:1][FF_TABLES-1:0][MAX_QUBITS-1:0] mask_q;
  pulse_id_t [NUM_QUBITS-1:0] identity_pulse_q;
  pulse_id_t [NUM_QUBITS-1:0][FF_PULSES-1:0] ff_pulse_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < FF_TABLES; t++) begin
      enable_q[t] <= rst_ni && cfg_i[t].enable;
    end
    cfg_q <= cfg_i;
    open_q <= rst_ni ? open : '0;
    checked_q <= rst_ni ? open_q : '0;
    for (int t = 0; t < FF_TABLES; t++) begin
      enable_checked_q[t] <= cfg_q[t].enable;
      mask_q[1][t] <= cfg_i[t].mask;
      for (int k = 2; k <= MaskLead; k++) begin
        mask_q[k][t] <= mask_q[k-1][t];
      end
    end
    identity_pulse_q <= identity_pulse_i;
    ff_pulse_q <= ff_pulse_i;
  end

  function automatic int unsigned sources_of(logic [MAX_QUBITS-1:0] mask);
    int unsigned count;
    count = 0;
    for (int s = 0; s < MAX_QUBITS; s++) begin
      count += 32'(mask[s]);
    end
    return count;
  endfunction

  always_comb begin
    if (rst_ni) begin
      assume (identity_pulse_i == identity_pulse_q && ff_pulse_i == ff_pulse_q);
      assume ((host_req_i & (host_req_i - 1'b1)) == '0);
      for (int t = 0; t < FF_TABLES; t++) begin
        assume (sources_of(cfg_i[t].mask) <= FF_MAX_SOURCES);
        if (cfg_i[t].mask != cfg_q[t].mask || cfg_i[t].states != cfg_q[t].states) begin
          assume (open_q[t] && !cfg_i[t].enable);
        end
        if (cfg_i[t].enable) begin
          for (int k = 1; k <= MaskLead; k++) begin
            assume (mask_q[k][t] == cfg_i[t].mask);
          end
        end
        if (host_req_i[t]) begin
          assume (checked_q[t] && cfg_q[t].enable == enable_checked_q[t]);
        end
      end
    end else begin
      assume (host_req_i == '0);
      assume (result_valid_i == '0 && act_play_i == '0 && act_ff_i == '0 && trig_valid_i == '0);
    end
    for (int q = 0; q < NUM_QUBITS; q++) begin
      assume (!(act_play_i[q] && act_ff_i[q]));
    end
  end

  // Results across the network and the entries that they leave
  typedef struct packed {
    logic valid;
    logic herald;
    qstate_e state;
    logic adc_fault;
    logic [MEAS_INDEX_WIDTH-1:0] index;
  } flying_t;

  typedef struct packed {
    logic valid;
    qstate_e state;
    logic adc_fault;
    shot_t shot;
    logic [MEAS_INDEX_WIDTH-1:0] index;
  } source_t;

  flying_t [NUM_QUBITS-1:0][FEEDBACK_DEPTH-1:0] flying_q;
  source_t [NUM_QUBITS-1:0] source_q;
  shot_t [NUM_QUBITS-1:0] shot_q;
  logic [NUM_QUBITS-1:0] in_flight;
  logic [NUM_QUBITS-1:0] arriving;

  always_comb begin
    for (int s = 0; s < NUM_QUBITS; s++) begin
      in_flight[s] = 1'b0;
      for (int d = 0; d < FEEDBACK_DEPTH; d++) begin
        in_flight[s] |= flying_q[s][d].valid;
      end
      arriving[s] = flying_q[s][FEEDBACK_DEPTH-1].valid && !flush_i[s];
    end
  end

  always_ff @(posedge clk_i) begin
    shot_q <= shot_i;
    for (int s = 0; s < NUM_QUBITS; s++) begin
      if (!rst_ni) begin
        flying_q[s] <= '0;
        source_q[s].valid <= 1'b0;
      end else begin
        flying_q[s][0].valid <= result_valid_i[s] && !flush_i[s];
        for (int d = 1; d < FEEDBACK_DEPTH; d++) begin
          flying_q[s][d].valid <= flying_q[s][d-1].valid && !flush_i[s];
        end
        if (arriving[s] && !flying_q[s][FEEDBACK_DEPTH-1].herald) begin
          source_q[s].valid <= 1'b1;
          source_q[s].state <= flying_q[s][FEEDBACK_DEPTH-1].state;
          source_q[s].adc_fault <= flying_q[s][FEEDBACK_DEPTH-1].adc_fault;
          source_q[s].shot <= shot_i[s];
          source_q[s].index <= flying_q[s][FEEDBACK_DEPTH-1].index;
        end
        if (flush_i[s] || clear_i[s]) begin
          source_q[s].valid <= 1'b0;
        end
      end
      flying_q[s][0].herald <= result_herald_i[s];
      flying_q[s][0].state <= result_state_i[s];
      flying_q[s][0].adc_fault <= result_adc_i[s];
      flying_q[s][0].index <= result_index_i[s];
      for (int d = 1; d < FEEDBACK_DEPTH; d++) begin
        flying_q[s][d].herald <= flying_q[s][d-1].herald;
        flying_q[s][d].state <= flying_q[s][d-1].state;
        flying_q[s][d].adc_fault <= flying_q[s][d-1].adc_fault;
        flying_q[s][d].index <= flying_q[s][d-1].index;
      end
    end
  end

  // A lane keeps its shot while a result of its own crosses the network, and takes a strobe or
  // stops only once none is left
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_QUBITS; s++) begin
        if (in_flight[s]) begin
          assume (shot_i[s] == shot_q[s] && !clear_i[s]);
        end
      end
    end
  end

  // Syndrome and lookup of a table over the entries of this cycle
  function automatic ff_syndrome_t syndrome_of(ff_table_cfg_t cfg, source_t [NUM_QUBITS-1:0] src);
    int unsigned  bit_index;
    ff_syndrome_t syndrome;
    bit_index = 0;
    syndrome  = '0;
    for (int s = 0; s < MAX_QUBITS; s++) begin
      if (cfg.mask[s]) begin
        if (s < NUM_QUBITS) begin
          syndrome[bit_index] = src[s].valid && cfg.states[src[s].state];
        end
        bit_index++;
      end
    end
    return syndrome;
  endfunction

  function automatic logic hit_of(ff_table_cfg_t cfg, source_t [NUM_QUBITS-1:0] src, shot_t shot,
                                  logic [MAX_QUBITS-1:0][MEAS_INDEX_WIDTH-1:0] index);
    logic hit;
    hit = cfg.enable;
    for (int s = 0; s < MAX_QUBITS; s++) begin
      if (cfg.mask[s]) begin
        if (s >= NUM_QUBITS) begin
          hit = 1'b0;
        end else if (!src[s].valid || src[s].shot != shot || src[s].index != index[s]
                     || index[s] == MEAS_INDEX_NONE) begin
          hit = 1'b0;
        end
      end
    end
    return hit;
  endfunction

  function automatic logic fault_of(ff_table_cfg_t cfg, source_t [NUM_QUBITS-1:0] src);
    logic fault;
    fault = 1'b0;
    for (int s = 0; s < NUM_QUBITS; s++) begin
      if (cfg.mask[s] && src[s].valid && src[s].adc_fault) begin
        fault = 1'b1;
      end
    end
    return fault;
  endfunction

  // Every table reads its RAM at the syndrome of the cycle before while it was enabled then
  ff_syndrome_t [FF_TABLES-1:0] syndrome;
  ff_syndrome_t [FF_TABLES-1:0] syndrome_q;

  always_comb begin
    for (int t = 0; t < FF_TABLES; t++) begin
      syndrome[t] = syndrome_of(cfg_i[t], source_q);
    end
  end

  always_ff @(posedge clk_i) begin
    syndrome_q <= syndrome;
  end

  // Acts of every lane on their way to the port, indexed by the cycles since the act
  typedef struct packed {
    logic valid;
    logic ff;
    logic hit;
    logic fault;
    ff_table_t table_id;
    ff_syndrome_t syndrome;
    logic known;
    logic looked;
    drive_req_t request;
  } act_t;

  act_t [NUM_QUBITS-1:0][Cause:1] act_q;
  logic [NUM_QUBITS-1:0][DRIVE_DEPTH:1] engine_q;
  drive_req_t [NUM_QUBITS-1:0][DRIVE_DEPTH:1] engine_request_q;
  act_t [NUM_QUBITS-1:0] looked_up;
  act_t [NUM_QUBITS-1:0] read;

  function automatic pulse_id_t pulse_of(int q, logic [FF_CODE_WIDTH-1:0] code);
    return (code == '0) ? identity_pulse_i[q] : ff_pulse_i[q][code-1];
  endfunction

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      // the lookup in the cycle after the act, on the entries and the settings of that cycle
      looked_up[q] = act_q[q][Lookup];
      if (act_q[q][Lookup].ff) begin
        looked_up[q].hit =
            hit_of(cfg_i[req_q[q].table_id], source_q, req_q[q].shot, req_q[q].index);
        looked_up[q].fault = fault_of(cfg_i[req_q[q].table_id], source_q);
        looked_up[q].syndrome = syndrome[req_q[q].table_id];
      end
      // the word is read one cycle later, and its pulse is known for the kept address
      read[q] = act_q[q][Read];
      if (act_q[q][Read].ff) begin
        read[q].known = act_q[q][Read].syndrome == kept_addr[act_q[q][Read].table_id];
        read[q].request.pulse =
            pulse_of(q, kept_word[act_q[q][Read].table_id][FF_CODE_WIDTH*q+:FF_CODE_WIDTH]);
        read[q].request.phase_reset = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      if (!rst_ni) begin
        act_q[q] <= '0;
        engine_q[q] <= '0;
      end else begin
        act_q[q][1] <= '0;
        act_q[q][1].valid <= (act_play_i[q] || act_ff_i[q]) && !flush_i[q];
        act_q[q][1].ff <= act_ff_i[q];
        act_q[q][1].table_id <= ff_table_i[q];
        act_q[q][1].known <= act_play_i[q];
        act_q[q][1].looked <= act_ff_i[q] && !flush_i[q];
        act_q[q][1].request <= play_i[q];
        for (int k = 2; k <= Cause; k++) begin
          act_q[q][k] <= (k == Lookup + 1) ? looked_up[q] : (k == Read + 1) ? read[q]
                       : act_q[q][k-1];
          // a flush cancels the act up to the cycle before its port cycle
          act_q[q][k].valid <= act_q[q][k-1].valid && !flush_i[q];
        end
        engine_q[q][1] <= trig_valid_i[q] && !flush_i[q];
        for (int k = 2; k <= DRIVE_DEPTH; k++) begin
          engine_q[q][k] <= engine_q[q][k-1] && !flush_i[q];
        end
      end
      engine_request_q[q][1] <= trig_i[q];
      for (int k = 2; k <= DRIVE_DEPTH; k++) begin
        engine_request_q[q][k] <= engine_request_q[q][k-1];
      end
    end
  end

  // Properties
  logic [NUM_QUBITS-1:0] lane_due;
  logic [NUM_QUBITS-1:0] engine_due;
  logic [NUM_QUBITS-1:0] port_open_q;
  logic [NUM_QUBITS-1:0] meeting_q;

  always_comb begin
    for (int q = 0; q < NUM_QUBITS; q++) begin
      lane_due[q]   = act_q[q][Port].valid && (!act_q[q][Port].ff || act_q[q][Port].hit);
      engine_due[q] = engine_q[q][DRIVE_DEPTH];
    end
  end

  always_ff @(posedge clk_i) begin
    port_open_q <= drive_valid & ~flush_i & ~drive_ready_i;
    meeting_q   <= drive_valid & ~flush_i & lane_due & engine_due;
  end

  for (genvar q = 0; q < NUM_QUBITS; q++) begin : g_lane
    act_t answer;
    act_t cause;

    assign answer = act_q[q][Answer];
    assign cause  = act_q[q][Cause];

    always_comb begin
      if (rst_ni) begin
        // the tables answer a hit with its trigger, and mark a miss or a hit on a faulty source
        // after the port cycle, unless a flush cancelled the lookup
        a_hit : assert (ff_valid[q] == (answer.valid && answer.ff && answer.hit && !flush_i[q]));
        a_miss : assert (timeout[q] == (cause.valid && cause.ff && !cause.hit));
        a_fault : assert (adc[q] == (cause.valid && cause.ff && cause.hit && cause.fault));
        // every trigger at the port is a lane trigger of an act exactly PLAY_LATENCY ago or an
        // engine trigger, and the engine's wins a meeting
        a_port : assert (drive_valid[q] == (lane_due[q] || engine_due[q]));
        if (engine_due[q]) begin
          a_engine_request :
          assert (drive_pulse[q] == engine_request_q[q][DRIVE_DEPTH].pulse
              && drive_phase_reset[q] == engine_request_q[q][DRIVE_DEPTH].phase_reset);
        end else if (lane_due[q] && act_q[q][Port].known) begin
          a_lane_request :
          assert (drive_pulse[q] == act_q[q][Port].request.pulse
              && drive_phase_reset[q] == act_q[q][Port].request.phase_reset);
        end
        // a lane trigger is dropped only by a low ready or an engine trigger, never by another
        // lane trigger
        a_fault_report : assert (drive_fault[q] == (port_open_q[q] || meeting_q[q]));
      end
    end
  end

  // A table is open only while it is disabled and no lookup of it is in flight, from the cycle
  // after the act through the port cycle, and its one RAM port never sees the host and a lookup
  // read in one cycle
  logic [FF_TABLES-1:0] in_flight_lookup;

  always_comb begin
    in_flight_lookup = '0;
    for (int q = 0; q < NUM_QUBITS; q++) begin
      for (int k = 1; k <= Port; k++) begin
        if (act_q[q][k].looked) begin
          in_flight_lookup[act_q[q][k].table_id] = 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_ram
    always_comb begin
      if (rst_ni) begin
        if (open[t]) begin
          a_open : assert (!cfg_i[t].enable && !enable_q[t] && !in_flight_lookup[t]);
        end
        a_ram_no_meeting : assert (!(host_req_i[t] && enable_q[t]));
        if (enable_q[t]) begin
          a_ram_lookup : assert (ram_ce[t] && !ram_we[t] && ram_addr[t] == syndrome_q[t]);
        end else if (host_req_i[t]) begin
          a_ram_host :
          assert (ram_ce[t] && ram_we[t] == host_we_i && ram_addr[t] == host_addr_i
                  && (!host_we_i || ram_wdata[t] == host_wdata_i));
        end else begin
          a_ram_idle : assert (!ram_ce[t]);
        end
      end
    end
  end

`ifndef FV_NO_HELPERS
  // Helper invariants for induction: the network's stages and entries hold what the harness has
  // presented, and the table settings copies are those of the cycle before
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_QUBITS; s++) begin
        assert (entry_valid[s] == source_q[s].valid);
        if (source_q[s].valid) begin
          assert (entry[s].state == source_q[s].state
                            && entry[s].adc_fault == source_q[s].adc_fault
                            && entry[s].shot == source_q[s].shot
                            && entry[s].index == source_q[s].index);
        end
        for (int d = 0; d < FEEDBACK_DEPTH; d++) begin
          assert (u_feedback.stage_valid_q[d][s] == flying_q[s][d].valid);
          if (flying_q[s][d].valid) begin
            assert (u_feedback.stage_result_q[d][s].state == flying_q[s][d].state
                && u_feedback.stage_result_q[d][s].adc_fault == flying_q[s][d].adc_fault
                && u_feedback.stage_result_q[d][s].tag.herald == flying_q[s][d].herald
                && u_feedback.stage_result_q[d][s].tag.index == flying_q[s][d].index);
          end
        end
        assert (u_feedback.shot_q[s] == shot_q[s]);
      end
      for (int t = 0; t < FF_TABLES; t++) begin
        assert (u_feedforward.enable_q[t] == enable_q[t]);
        if (enable_q[t]) begin
          assert (u_feedforward.mask_q[t] == cfg_q[t].mask
                           && u_feedforward.states_q[t] == cfg_q[t].states);
        end
      end
    end
  end
`endif

  // Reach: a hit on four sources whose last result arrived in the act cycle, a miss of the same
  // lookup one cycle earlier, a hit that plays an ff pulse from an entry that the host wrote, an
  // engine trigger that takes a hit's port cycle, and an ADC fault
  logic          [NUM_QUBITS-1:0] arrived_q;
  logic          [ FF_TABLES-1:0] written_q;
  ff_table_cfg_t                  looked_cfg;
  logic                           late_source;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_QUBITS; s++) begin
      arrived_q[s] <= arriving[s] && !flying_q[s][FEEDBACK_DEPTH-1].herald;
    end
    for (int t = 0; t < FF_TABLES; t++) begin
      if (!rst_ni) begin
        written_q[t] <= 1'b0;
      end else if (ram_ce[t] && ram_we[t] && ram_addr[t] == kept_addr[t]) begin
        written_q[t] <= 1'b1;
      end
    end
  end

  assign looked_cfg = cfg_i[req_q[0].table_id];
  assign late_source = arriving[0] && !flying_q[0][FEEDBACK_DEPTH-1].herald
      && flying_q[0][FEEDBACK_DEPTH-1].index == req_q[0].index[0] && shot_i[0] == req_q[0].shot;

  always_comb begin
    if (rst_ni) begin
      c_deadline_hit :
      cover (act_q[0][Lookup].ff && looked_up[0].hit
                              && looked_cfg.mask == MAX_QUBITS'(2 ** NUM_QUBITS - 1) && arrived_q[0]);
      c_late_miss :
      cover (act_q[0][Lookup].ff && !looked_up[0].hit && looked_cfg.enable
                           && looked_cfg.mask == MAX_QUBITS'(1) && late_source);
      c_written_pulse :
      cover (drive_valid[0] && lane_due[0] && act_q[0][Port].ff
                               && act_q[0][Port].known && !engine_due[0]
                               && written_q[act_q[0][Port].table_id]
                               && drive_pulse[0] == ff_pulse_i[0][2]
                               && ff_pulse_i[0][2] != identity_pulse_i[0]);
      c_engine_wins : cover (drive_valid[0] && engine_due[0] && lane_due[0] && act_q[0][Port].ff);
      c_adc : cover (adc[0]);
    end
  end

endmodule
