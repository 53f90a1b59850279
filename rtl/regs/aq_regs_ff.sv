// Settings of the feedforward tables and the host windows onto their entries.
//
// A table's mask, state set and entries belong to its lookups while it is enabled or a lookup of it
// is in flight, so we take those accesses only while the feedforward unit reports the table open
// and refuse them otherwise. The enable can be written at any time. Entry accesses leave on one
// shared RAM port with a request bit per table, with the timing of the kernel windows.

`include "aq_assert.svh"

module aq_regs_ff
  import aq_pkg::*;
  import aq_reg_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // register bus
    input  logic                          wr_decode_i,
    input  reg_access_t                   wr_decode_access_i,
    input  logic                          wr_valid_i,
    input  reg_access_t                   wr_access_i,
    input  reg_data_t                     wr_data_i,
    output logic                          wr_refuse_o,
    input  logic                          rd_issue_i,
    input  reg_access_t                   rd_issue_access_i,
    input  logic                          rd_sample_i,
    input  reg_access_t                   rd_sample_access_i,
    output reg_data_t                     rd_word_o,
    output reg_data_t                     rd_entry_o,
    output logic                          rd_refuse_o,
    // tables
    output ff_table_cfg_t [FF_TABLES-1:0] cfg_o,
    input  logic          [FF_TABLES-1:0] open_i,
    output logic          [FF_TABLES-1:0] req_o,
    output logic                          we_o,
    output ff_syndrome_t                  addr_o,
    output ff_entry_t                     wdata_o,
    input  ff_entry_t     [FF_TABLES-1:0] rdata_i
);

  localparam int unsigned StateBits = $bits(cfg_o[0].states);
  localparam int unsigned CountWidth = $clog2(MAX_QUBITS + 1);

  typedef logic [FF_TABLES-1:0] table_set_t;
  typedef logic [MAX_QUBITS-1:0] mask_t;
  typedef logic [StateBits-1:0] states_t;

  function automatic logic [CountWidth-1:0] count_sources(mask_t mask);
    logic [CountWidth-1:0] count = '0;
    for (int unsigned q = 0; q < MAX_QUBITS; q++) begin
      count += CountWidth'(mask[q]);
    end
    return count;
  endfunction

  // Write decode, registered in the decode cycle so that the execute cycle only gates it
  table_set_t table_hit;
  table_set_t entry_hit;
  table_set_t ctrl_select_q;
  table_set_t mask_select_q;
  table_set_t states_select_q;
  table_set_t entry_select_q;

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_decode
    assign table_hit[t] = (wr_decode_access_i.region == REGION_FF) &&
                          (wr_decode_access_i.index == qubit_id_t'(t));
    assign entry_hit[t] = (wr_decode_access_i.region == REGION_FF_ENTRY) &&
                          (wr_decode_access_i.index == qubit_id_t'(t));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_select_q   <= '0;
      mask_select_q   <= '0;
      states_select_q <= '0;
      entry_select_q  <= '0;
    end else if (wr_decode_i) begin
      ctrl_select_q   <= (wr_decode_access_i.offset == FF_CTRL) ? table_hit : '0;
      mask_select_q   <= (wr_decode_access_i.offset == FF_MASK) ? table_hit : '0;
      states_select_q <= (wr_decode_access_i.offset == FF_STATES) ? table_hit : '0;
      entry_select_q  <= entry_hit;
    end
  end

  // Refusals. The open inputs are used as they are, like the idle inputs of the other windows.
  table_set_t guarded_select;
  logic mask_too_wide;
  logic refuse_closed;
  logic refuse_mask;

  assign guarded_select = mask_select_q | states_select_q | entry_select_q;
  assign mask_too_wide = count_sources(wr_data_i[MAX_QUBITS-1:0]) > CountWidth'(FF_MAX_SOURCES);
  assign refuse_closed = wr_valid_i && (|(guarded_select & ~open_i));
  assign refuse_mask = wr_valid_i && (|mask_select_q) && mask_too_wide;

  assign wr_refuse_o = refuse_closed || refuse_mask;

  // Settings
  logic [FF_TABLES-1:0] enable_q;
  mask_t [FF_TABLES-1:0] mask_q;
  states_t [FF_TABLES-1:0] states_q;

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_table
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_q[t] <= 1'b0;
        mask_q[t]   <= '0;
        states_q[t] <= '0;
      end else begin
        if (wr_valid_i && ctrl_select_q[t]) begin
          enable_q[t] <= wr_data_i[FF_ENABLE_BIT];
        end
        if (wr_valid_i && mask_select_q[t] && open_i[t] && !mask_too_wide) begin
          mask_q[t] <= wr_data_i[MAX_QUBITS-1:0];
        end
        if (wr_valid_i && states_select_q[t] && open_i[t]) begin
          states_q[t] <= wr_data_i[StateBits-1:0];
        end
      end
    end

    assign cfg_o[t] = '{enable: enable_q[t], mask: mask_q[t], states: states_q[t]};
  end

  // Entry RAM requests, registered onto the shared port. Only the request bits wait for the open
  // check, so the open inputs never reach the address or data registers. The write's table and
  // region are already in its selects.
  logic unused_write_access;
  ff_table_t read_table;
  logic write_entry;
  logic read_entry;
  logic read_open;
  table_set_t req_d;

  assign unused_write_access = ^{wr_access_i.region, wr_access_i.index};
  assign read_table = rd_issue_access_i.index[FF_TABLE_WIDTH-1:0];
  assign write_entry = wr_valid_i && (|entry_select_q);
  assign read_entry = rd_issue_i && (rd_issue_access_i.region == REGION_FF_ENTRY);
  assign read_open = open_i[read_table];

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_request
    assign req_d[t] = open_i[t] && ((wr_valid_i && entry_select_q[t]) ||
                                    (read_entry && (read_table == ff_table_t'(t))));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
      we_o <= 1'b0;
      addr_o <= '0;
      wdata_o <= '0;
    end else begin
      req_o <= req_d;
      if (write_entry || read_entry) begin
        we_o <= write_entry;
        addr_o <= write_entry ? wr_access_i.offset[2+:FF_SYNDROME_WIDTH] :
                                rd_issue_access_i.offset[2+:FF_SYNDROME_WIDTH];
      end
      if (write_entry) begin
        wdata_o <= wr_data_i;
      end
    end
  end

  // Entry read data returns RAM_READ_LATENCY cycles after the request is on the port. One read is
  // in flight at a time, so its refusal and table are held until the response.
  localparam int unsigned ReturnStages = RAM_READ_LATENCY + 1;

  logic [ReturnStages-1:0] read_ram_q;
  ff_table_t read_table_q;
  logic read_refuse_q;
  reg_data_t rd_entry_q;
  ff_table_t sample_table;
  logic sample_setting;

  assign sample_table   = rd_sample_access_i.index[FF_TABLE_WIDTH-1:0];
  assign sample_setting = rd_sample_i && (rd_sample_access_i.region == REGION_FF);

  // A settings read is refused in its sample cycle, an entry read in its issue cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ram_q <= '0;
      read_table_q <= '0;
      read_refuse_q <= 1'b0;
    end else begin
      read_ram_q <= {read_ram_q[ReturnStages-2:0], read_entry && read_open};
      if (read_entry) begin
        read_table_q  <= read_table;
        read_refuse_q <= !read_open;
      end else if (sample_setting) begin
        read_refuse_q <= (rd_sample_access_i.offset inside {FF_MASK, FF_STATES}) &&
                         !open_i[sample_table];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_ram_q[ReturnStages-1]) begin
      rd_entry_q <= rdata_i[read_table_q];
    end
  end

  assign rd_entry_o  = rd_entry_q;
  assign rd_refuse_o = read_refuse_q;

  // Settings read sample
  reg_data_t read_value;
  reg_data_t rd_word_q;

  always_comb begin
    read_value = '0;
    unique case (rd_sample_access_i.offset)
      FF_CTRL:   read_value[FF_ENABLE_BIT] = enable_q[sample_table];
      FF_MASK:   read_value[MAX_QUBITS-1:0] = mask_q[sample_table];
      FF_STATES: read_value[StateBits-1:0] = states_q[sample_table];
      FF_STATUS: read_value[FF_OPEN_BIT] = open_i[sample_table];
      default:   read_value = '0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (sample_setting) begin
      rd_word_q <= read_value;
    end
  end

  assign rd_word_o = rd_word_q;

  // Invariants. The feedforward unit keeps a table closed while it is enabled, and the bus holds
  // back window reads while FF_CTRL is written, so a host request never meets an enabled table.
  `AQ_STATIC_ASSERT(s_entry_fits, $bits(ff_entry_t) == REG_DATA_WIDTH)
  `AQ_STATIC_ASSERT(s_window_fits, FF_TABLE_DEPTH * 4 == FF_ENTRY_STRIDE)
  `AQ_STATIC_ASSERT(s_tables_fit,
                    FF_TABLES * FF_STRIDE <= 'h1000 && FF_TABLES <= 2 ** QUBIT_ID_WIDTH)
  `AQ_ASSERT(a_one_port_user, !(write_entry && read_entry), clk_i, rst_ni)
  `AQ_ASSERT_ONEHOT0(a_req_onehot, req_o, clk_i, rst_ni)
  `AQ_ASSERT(a_req_open, |(req_o & ~$past(open_i)) == 1'b0, clk_i, rst_ni)
  `AQ_ASSERT(a_closed_while_enabled, |(open_i & enable_q) == 1'b0, clk_i, rst_ni)
  `AQ_ASSERT(a_req_disabled, |(req_o & enable_q) == 1'b0, clk_i, rst_ni)
  `AQ_ASSERT_KNOWN(a_ports_known, {req_o, we_o, addr_o, cfg_o}, clk_i, rst_ni)

  for (genvar t = 0; t < FF_TABLES; t++) begin : g_check
    `AQ_ASSERT(a_mask_sources, count_sources(mask_q[t]) <= CountWidth'(FF_MAX_SOURCES), clk_i,
               rst_ni)
    `AQ_ASSERT(a_frozen_while_closed, !open_i[t] |=> $stable({mask_q[t], states_q[t]}), clk_i,
               rst_ni)
  end

  `AQ_COVER(c_refused_closed, refuse_closed, clk_i, rst_ni)
  `AQ_COVER(c_refused_mask, refuse_mask && !refuse_closed, clk_i, rst_ni)
  `AQ_COVER(c_entry_read, |req_o && !we_o, clk_i, rst_ni)

endmodule
