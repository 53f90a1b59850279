// Host memory behind the AXI4 write master, with random backpressure

module tb_axi_mem
  import aq_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  longint                      cycle_i,
    input  logic                        awvalid_i,
    output logic                        awready_o,
    input  logic [AXI_ID_WIDTH-1:0]     awid_i,
    input  logic [AXI_ADDR_WIDTH-1:0]   awaddr_i,
    input  logic [7:0]                  awlen_i,
    input  logic [2:0]                  awsize_i,
    input  logic [1:0]                  awburst_i,
    input  logic [3:0]                  awcache_i,
    input  logic [2:0]                  awprot_i,
    input  logic                        wvalid_i,
    output logic                        wready_o,
    input  logic [AXI_DATA_WIDTH-1:0]   wdata_i,
    input  logic [AXI_DATA_WIDTH/8-1:0] wstrb_i,
    input  logic                        wlast_i,
    output logic                        bvalid_o,
    input  logic                        bready_i,
    output logic [AXI_ID_WIDTH-1:0]     bid_o,
    output logic [1:0]                  bresp_o,
    output int                          errors_o,
    output int                          bursts_o
);

  import "DPI-C" function void tb_mem_write(
    input longint addr,
    input bit [AXI_DATA_WIDTH-1:0] data
  );

  typedef struct {
    longint addr;
    int beats;
  } burst_t;

  // Settings, loaded by the testbench top (a window size of 0 leaves addresses unchecked)
  int awready_percent = 100;
  int wready_percent = 100;
  int bdelay_max = 0;
  int error_burst = -1;
  int seed = 1;
  longint window_base = 0;
  longint window_size = 0;

  burst_t address_queue[$];
  logic [AXI_DATA_WIDTH-1:0] data_queue[$];
  bit last_queue[$];
  longint response_due[$];
  bit response_error[$];
  longint cycle = 0;
  int burst_count = 0;
  int beat_in_burst = 0;

  // Bursts from address to response, and the cycle of the last OKAY for every beat address
  burst_t response_burst[$];
  burst_t answered;
  int in_flight = 0;
  int most_in_flight = 0;
  longint okay_cycle[longint];

  int errors = 0;
  bit [31:0] random_state = 0;

  assign errors_o = errors;
  assign bursts_o = burst_count;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR: host memory: %s", message);
  endfunction

  // xorshift32, so both simulators see the same backpressure
  function automatic int unsigned next_random(input int unsigned range);
    if (random_state == 0) random_state = 32'(seed) ^ 32'h9E37_79B9;
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state % (range + 1);
  endfunction

  function automatic bit draw(input int percent);
    return next_random(99) < percent;
  endfunction

  // Address and data channels
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      // Report traffic cut by a reset, so a case can show that it hit some
      if (address_queue.size() != 0 || data_queue.size() != 0 || response_due.size() != 0 ||
          bvalid_o || beat_in_burst != 0)
        $display("host memory: reset with %0d bursts, %0d beats and %0d responses in flight",
                 address_queue.size() + (beat_in_burst != 0), data_queue.size(),
                 response_due.size() + bvalid_o);
      awready_o <= 1'b0;
      wready_o <= 1'b0;
      bvalid_o <= 1'b0;
      bid_o <= '0;
      bresp_o <= 2'b00;
      address_queue.delete();
      data_queue.delete();
      last_queue.delete();
      response_due.delete();
      response_error.delete();
      response_burst.delete();
      beat_in_burst = 0;
      in_flight = 0;
    end else begin
      cycle++;

      if (awvalid_i && awready_o) begin
        burst_t burst;
        if ($isunknown({awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i}))
          fail("write address with unknown bits");
        if (awid_i != '0) fail($sformatf("awid %0d", awid_i));
        if (awsize_i != 3'd4) fail($sformatf("awsize %0d", awsize_i));
        if (awburst_i != 2'b01) fail($sformatf("awburst %0d", awburst_i));
        if (awcache_i != 4'b0011) fail($sformatf("awcache %b", awcache_i));
        if (awprot_i != 3'b000) fail($sformatf("awprot %b", awprot_i));
        if (awaddr_i[3:0] != 4'h0) fail($sformatf("awaddr %h not aligned", awaddr_i));
        if ((longint'(awaddr_i) & 64'hFFF) + (longint'(awlen_i) + 1) * 16 > 4096)
          fail($sformatf("burst at %h of %0d beats crosses 4 KiB", awaddr_i, awlen_i + 1));
        if (window_size != 0 && (longint'(awaddr_i) < window_base ||
            longint'(awaddr_i) + (longint'(awlen_i) + 1) * 16 > window_base + window_size))
          fail($sformatf("burst at %h of %0d beats leaves the ring", awaddr_i, awlen_i + 1));
        burst.addr = longint'(awaddr_i);
        burst.beats = int'(awlen_i) + 1;
        address_queue.push_back(burst);
        in_flight++;
        if (in_flight > most_in_flight) most_in_flight = in_flight;
      end

      if (wvalid_i && wready_o) begin
        if ($isunknown({wdata_i, wstrb_i, wlast_i})) fail("write data with unknown bits");
        if (wstrb_i != '1) fail($sformatf("wstrb %h", wstrb_i));
        data_queue.push_back(wdata_i);
        last_queue.push_back(wlast_i);
      end

      // Beats retire once their burst address is known, so data may lead the address
      while (address_queue.size() != 0 && data_queue.size() != 0) begin
        burst_t burst;
        bit last;
        burst = address_queue[0];
        last = last_queue.pop_front();
        tb_mem_write(burst.addr + 16 * beat_in_burst, data_queue.pop_front());
        beat_in_burst++;
        if (last != (beat_in_burst == burst.beats))
          fail($sformatf("wlast %0d on beat %0d of %0d", last, beat_in_burst, burst.beats));
        if (beat_in_burst == burst.beats) begin
          void'(address_queue.pop_front());
          beat_in_burst = 0;
          // BVALID rises 1 to bdelay_max cycles after the last beat, and never sooner than the
          // response before it
          response_due.push_back(cycle + longint'(next_random(bdelay_max)) - 1);
          response_error.push_back(burst_count == error_burst);
          response_burst.push_back(burst);
          burst_count++;
        end
      end

      // Write responses in order, each no earlier than its draw
      if (bvalid_o && bready_i) begin
        bvalid_o <= 1'b0;
        in_flight--;
        if (bresp_o == 2'b00)
          for (int beat = 0; beat < answered.beats; beat++)
            okay_cycle[answered.addr + 16 * beat] = cycle_i;
      end
      if ((!bvalid_o || bready_i) && response_due.size() != 0 && response_due[0] <= cycle) begin
        void'(response_due.pop_front());
        answered = response_burst.pop_front();
        bvalid_o <= 1'b1;
        bresp_o <= response_error.pop_front() ? 2'b10 : 2'b00;
      end

      awready_o <= draw(awready_percent);
      wready_o <= draw(wready_percent);
    end
  end

  // Cycle of the OKAY that last covered a beat address, -1 if none did
  function automatic longint okay_cycle_of(input longint addr);
    return okay_cycle.exists(addr) ? okay_cycle[addr] : -1;
  endfunction

  // Master handshake rules
  property held(valid, ready);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid;
  endproperty

  property stable_payload(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> $stable(payload);
  endproperty

  aw_held: assert property (held(awvalid_i, awready_o)) else fail("awvalid dropped before awready");
  w_held: assert property (held(wvalid_i, wready_o)) else fail("wvalid dropped before wready");
  aw_stable: assert property (stable_payload(awvalid_i, awready_o, {awid_i, awaddr_i, awlen_i, awsize_i, awburst_i}))
    else fail("aw payload changed while waiting");
  w_stable: assert property (stable_payload(wvalid_i, wready_o, {wdata_i, wlast_i}))
    else fail("w payload changed while waiting");
  aw_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(awvalid_i))
    else fail("awvalid unknown");
  w_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(wvalid_i))
    else fail("wvalid unknown");
  b_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(bready_i))
    else fail("bready unknown");

endmodule
