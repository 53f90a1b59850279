// Host: AXI4-Lite register driver, setup script and ring consumer

module tb_host
  import aq_pkg::*;
#(
    parameter int unsigned NumQubits = 16
) (
    input  logic                        clk_i,
    input  longint                      cycle_i,
    output logic                        rst_no,
    output logic                        awvalid_o,
    input  logic                        awready_i,
    output logic [REG_ADDR_WIDTH-1:0]   awaddr_o,
    output logic [2:0]                  awprot_o,
    output logic                        wvalid_o,
    input  logic                        wready_i,
    output logic [REG_DATA_WIDTH-1:0]   wdata_o,
    output logic [REG_DATA_WIDTH/8-1:0] wstrb_o,
    input  logic                        bvalid_i,
    output logic                        bready_o,
    input  logic [1:0]                  bresp_i,
    output logic                        arvalid_o,
    input  logic                        arready_i,
    output logic [REG_ADDR_WIDTH-1:0]   araddr_o,
    output logic [2:0]                  arprot_o,
    input  logic                        rvalid_i,
    output logic                        rready_o,
    input  logic [REG_DATA_WIDTH-1:0]   rdata_i,
    input  logic [1:0]                  rresp_i,
    input  logic                        irq_i,
    output int                          errors_o
);

  import "DPI-C" function longint tb_reg_addr(
    input string name,
    input int index,
    input int element
  );

  // Longest wait for any one bus response
  localparam int unsigned ResponseLimit = 1000;

  int errors = 0;
  bit bus_busy = 0;
  bit in_reset = 1;

  assign errors_o = errors;

  function automatic void fail(input string message);
    errors++;
    $display("ERROR: host at cycle %0d: %s", cycle_i, message);
  endfunction

  // The reset falls just after time 0, so that simulators which start registers at random values
  // see its edge and clear every register before the first clock
  initial begin
    rst_no = 1'b1;
    #0.5 rst_no = 1'b0;
  end

  initial begin
    awvalid_o = 1'b0;
    wvalid_o = 1'b0;
    bready_o = 1'b1;
    arvalid_o = 1'b0;
    rready_o = 1'b1;
    awaddr_o = '0;
    awprot_o = '0;
    wdata_o = '0;
    wstrb_o = '0;
    araddr_o = '0;
    arprot_o = '0;
  end

  // Bus access, one transaction at a time, or a write and a read at once by race

  task automatic lock_bus();
    while (bus_busy) @(posedge clk_i);
    bus_busy = 1;
  endtask

  task automatic unlock_bus();
    bus_busy = 0;
  endtask

  // Valid is dropped on its handshake and nowhere else, and bready and rready stay high, so no
  // signal gets two nonblocking assignments in one time step. Verilator does not keep their order
  // across task calls in a suspended process.
  task automatic write(input longint addr, input logic [31:0] data, output logic [1:0] resp);
    bit address_done;
    bit data_done;
    int unsigned waited;
    address_done = 0;
    data_done = 0;
    waited = 0;
    lock_bus();
    awvalid_o <= 1'b1;
    awaddr_o <= REG_ADDR_WIDTH'(addr);
    wvalid_o <= 1'b1;
    wdata_o <= data;
    wstrb_o <= '1;
    resp = 2'bxx;
    forever begin
      @(posedge clk_i);
      if (awvalid_o && awready_i) begin
        address_done = 1;
        awvalid_o <= 1'b0;
      end
      if (wvalid_o && wready_i) begin
        data_done = 1;
        wvalid_o <= 1'b0;
      end
      if (bvalid_i && bready_o) begin
        if (!(address_done && data_done)) fail($sformatf("write response to %h before its request", addr));
        resp = bresp_i;
        break;
      end
      if (++waited > ResponseLimit) begin
        fail($sformatf("no response to the write of %h", addr));
        awvalid_o <= 1'b0;
        wvalid_o <= 1'b0;
        break;
      end
    end
    unlock_bus();
  endtask

  task automatic read(input longint addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned waited;
    waited = 0;
    lock_bus();
    arvalid_o <= 1'b1;
    araddr_o <= REG_ADDR_WIDTH'(addr);
    data = 'x;
    resp = 2'bxx;
    forever begin
      @(posedge clk_i);
      if (arvalid_o && arready_i) arvalid_o <= 1'b0;
      if (rvalid_i && rready_o) begin
        if (arvalid_o && !arready_i) fail($sformatf("read data of %h before its address", addr));
        data = rdata_i;
        resp = rresp_i;
        break;
      end
      if (++waited > ResponseLimit) begin
        fail($sformatf("no response to the read of %h", addr));
        arvalid_o <= 1'b0;
        break;
      end
    end
    unlock_bus();
  endtask

  // A write and a read at once, as a master may issue them. AW, W and AR are offered aw, w and ar
  // cycles after the cycle the task starts in, and each must be taken in the cycle it is offered,
  // since the slave is idle. Both responses are awaited.
  task automatic race(input longint write_addr, input logic [31:0] write_data, input longint read_addr,
                      input int aw, input int w, input int ar, output logic [1:0] write_resp,
                      output logic [31:0] read_data, output logic [1:0] read_resp);
    bit write_done;
    bit read_done;
    int unsigned step;
    step = 0;
    write_done = 0;
    read_done = 0;
    write_resp = 2'bxx;
    read_resp = 2'bxx;
    read_data = 'x;
    lock_bus();
    forever begin
      if (step == aw) begin
        awvalid_o <= 1'b1;
        awaddr_o <= REG_ADDR_WIDTH'(write_addr);
      end
      if (step == w) begin
        wvalid_o <= 1'b1;
        wdata_o <= write_data;
        wstrb_o <= '1;
      end
      if (step == ar) begin
        arvalid_o <= 1'b1;
        araddr_o <= REG_ADDR_WIDTH'(read_addr);
      end
      @(posedge clk_i);

      // Handshakes of the cycle that just ended, which is cycle `step` of the task
      if (awvalid_o) begin
        if (!awready_i || step != aw) fail($sformatf("race: write address of %h not taken when offered", write_addr));
        awvalid_o <= 1'b0;
      end
      if (wvalid_o) begin
        if (!wready_i || step != w) fail($sformatf("race: write data of %h not taken when offered", write_addr));
        wvalid_o <= 1'b0;
      end
      if (arvalid_o) begin
        if (!arready_i || step != ar) fail($sformatf("race: read address of %h not taken when offered", read_addr));
        arvalid_o <= 1'b0;
      end
      if (bvalid_i && bready_o && !write_done) begin
        if (step < aw || step < w) fail($sformatf("write response to %h before its request", write_addr));
        write_resp = bresp_i;
        write_done = 1;
      end
      if (rvalid_i && rready_o && !read_done) begin
        if (step < ar) fail($sformatf("read data of %h before its address", read_addr));
        read_data = rdata_i;
        read_resp = rresp_i;
        read_done = 1;
      end
      if (write_done && read_done) break;
      if (++step > ResponseLimit) begin
        fail($sformatf("race: no response to the write of %h or the read of %h", write_addr, read_addr));
        awvalid_o <= 1'b0;
        wvalid_o <= 1'b0;
        arvalid_o <= 1'b0;
        break;
      end
    end
    unlock_bus();
  endtask

  function automatic longint address(input string name, input int index, input int element);
    longint addr;
    addr = tb_reg_addr(name, index, element);
    if (addr < 0) $fatal(1, "register %s is not in the header", name);
    return addr;
  endfunction

  // Reset, asserted from the cycle after the command for `hold` cycles. The script goes on
  // `settle` cycles after the release, so with 0 its next access is offered in the first cycle
  // out of reset
  task automatic apply_reset(input int hold, input int settle);
    in_reset = 1;
    rst_no <= 1'b0;
    repeat (hold) @(posedge clk_i);
    rst_no <= 1'b1;
    repeat (settle) @(posedge clk_i);
    in_reset = 0;
  endtask

  `include "tb_consumer.svh"

  // Setup script
  task automatic run_script(input string dir);
    string path;
    string command;
    string name;
    int fd;
    int index;
    int element;
    longint value;
    longint mask;
    longint limit;
    int resp_expected;
    logic [31:0] data;
    logic [1:0] resp;
    int line = 0;


    // First reset release, so cycle 0 is the first cycle out of reset
    while (cycle_i < -3) @(posedge clk_i);
    rst_no <= 1'b1;
    repeat (2) @(posedge clk_i);
    in_reset = 0;

    load_records(dir);
    path = {dir, "/host.txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);

    while ($fscanf(fd, "%s", command) == 1) begin
      line++;
      case (command)
        "at": begin
          void'($fscanf(fd, "%d\n", value));
          if (cycle_i > value - 1) fail($sformatf("script line %0d: at %0d reached late", line, value));
          while (cycle_i < value - 1) @(posedge clk_i);
        end
        "reset": begin
          void'($fscanf(fd, "%d\n", value));
          consumer_cut();
          apply_reset(int'(value), 2);
        end
        "reset_early": begin
          void'($fscanf(fd, "%d\n", value));
          consumer_cut();
          apply_reset(int'(value), 0);
        end
        "wr": begin
          void'($fscanf(fd, "%s %d %d %h %d\n", name, index, element, value, resp_expected));
          write(address(name, index, element), value[31:0], resp);
          if (resp !== 2'(resp_expected))
            fail($sformatf("script line %0d: write %s[%0d][%0d] = %h answered %0d, expected %0d", line,
                           name, index, element, value[31:0], resp, resp_expected));
        end
        "rd": begin
          void'($fscanf(fd, "%s %d %d %h %h %d\n", name, index, element, value, mask, resp_expected));
          read(address(name, index, element), data, resp);
          if (resp !== 2'(resp_expected))
            fail($sformatf("script line %0d: read %s[%0d][%0d] answered %0d, expected %0d", line, name,
                           index, element, resp, resp_expected));
          else if (((data ^ value[31:0]) & mask[31:0]) !== 0)
            fail($sformatf("script line %0d: read %s[%0d][%0d] = %h, expected %h under mask %h", line,
                           name, index, element, data, value[31:0], mask[31:0]));
        end
        "race": begin
          string read_name;
          int read_index;
          int read_element;
          longint read_value;
          int read_resp_expected;
          int aw;
          int w;
          int ar;
          logic [1:0] read_resp;
          void'($fscanf(fd, "%s %d %d %h %d %s %d %d %h %h %d %d %d %d\n", name, index, element, value,
                        resp_expected, read_name, read_index, read_element, read_value, mask,
                        read_resp_expected, aw, w, ar));
          race(address(name, index, element), value[31:0], address(read_name, read_index, read_element),
               aw, w, ar, resp, data, read_resp);
          if (resp !== 2'(resp_expected))
            fail($sformatf("script line %0d: write %s[%0d][%0d] = %h answered %0d, expected %0d", line,
                           name, index, element, value[31:0], resp, resp_expected));
          if (read_resp !== 2'(read_resp_expected))
            fail($sformatf("script line %0d: read %s[%0d][%0d] answered %0d, expected %0d", line,
                           read_name, read_index, read_element, read_resp, read_resp_expected));
          else if (((data ^ read_value[31:0]) & mask[31:0]) !== 0)
            fail($sformatf("script line %0d: read %s[%0d][%0d] = %h, expected %h under mask %h", line,
                           read_name, read_index, read_element, data, read_value[31:0], mask[31:0]));
        end
        "poll": begin
          void'($fscanf(fd, "%s %d %d %h %h %d\n", name, index, element, value, mask, limit));
          limit += cycle_i;
          forever begin
            read(address(name, index, element), data, resp);
            if (((data ^ value[31:0]) & mask[31:0]) === 0) break;
            if (cycle_i > limit) begin
              fail($sformatf("script line %0d: %s[%0d][%0d] = %h never matched %h under mask %h", line,
                             name, index, element, data, value[31:0], mask[31:0]));
              break;
            end
            repeat (8) @(posedge clk_i);
          end
        end
        "ring": begin
          void'($fscanf(fd, "%h %d %d %d\n", value, index, element, resp_expected));
          consumer_setup(value, index, element, resp_expected);
        end
        "irq": begin
          // Level in the cycle that began when the command was reached
          void'($fscanf(fd, "%d\n", index));
          @(posedge clk_i);
          if (irq_i !== index[0]) fail($sformatf("script line %0d: irq_o is %b, expected %0d", line, irq_i, index));
        end
        "drops": begin
          void'($fscanf(fd, "%d\n", index));
          read(address("REG_DROP_COUNT", 0, 0), data, resp);
          if (data !== 32'(sequence_gaps))
            fail($sformatf("drop count %0d, sequence numbers show %0d", data, sequence_gaps));
          if (sequence_gaps < index)
            fail($sformatf("%0d records dropped, the case needs at least %0d", sequence_gaps, index));
        end
        "consume": begin
          void'($fscanf(fd, "%d\n", index));
          consumer_enable(index != 0);
        end
        "drain": begin
          consumer_pass();
        end
        "rewind": begin
          consumer_rewind();
        end
        "records": begin
          void'($fscanf(fd, "%d %d\n", index, limit));
          consumer_wait(index, limit);
        end
        "done": begin
          break;
        end
        default: $fatal(1, "script line %0d: unknown command %s", line, command);
      endcase
    end
    $fclose(fd);
  endtask

endmodule
