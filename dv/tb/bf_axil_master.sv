// AXI4-Lite master with random valid and ready timing
`timescale 1ps / 1fs
module bf_axil_master (
    input  logic        clk,
    input  logic        rst,
    input  logic        rst_last,
    output logic [19:0] awaddr,
    output logic        awvalid,
    input  logic        awready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    output logic        wvalid,
    input  logic        wready,
    input  logic [ 1:0] bresp,
    input  logic        bvalid,
    output logic        bready,
    output logic [19:0] araddr,
    output logic        arvalid,
    input  logic        arready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp,
    input  logic        rvalid,
    output logic        rready
);
  import bf_tb_pkg::*;

  typedef struct {
    int id;
    bit write;
    bit [19:0] address;
    bit [31:0] data;
    bit [3:0] strobe;
    bit no_delay;
    bit [1:0] response;
  } request_t;

  request_t requests[$];
  request_t results[int];
  request_t current;
  bit active = 0;
  bit address_done;
  bit data_done;
  int address_wait;
  int data_wait;
  int next_id = 0;
  int max_delay = 3;
  int ready_stall_percent = 30;
  int timeout_cycles = 20000;
  int wait_cycles;

  task automatic access (input bit write, input bit [19:0] address, input bit [31:0] data,
                         input bit no_delay, output bit [31:0] read_data,
                         output bit [1:0] response, input bit [3:0] strobe = 4'hF);
    request_t request;
    request.id = next_id++;
    request.write = write;
    request.address = address;
    request.data = data;
    request.strobe = strobe;
    request.no_delay = no_delay;
    requests.push_back(request);
    while (!results.exists(request.id)) @(posedge clk);
    read_data = results[request.id].data;
    response  = results[request.id].response;
    results.delete(request.id);
  endtask

  task automatic write(input bit [19:0] address, input bit [31:0] data, output bit [1:0] response);
    bit [31:0] unused;
    access (1, address, data, 0, unused, response);
  endtask

  task automatic write_strobed(input bit [19:0] address, input bit [31:0] data, input bit [3:0] strobe,
                               output bit [1:0] response);
    bit [31:0] unused;
    access (1, address, data, 0, unused, response, strobe);
  endtask

  task automatic read(input bit [19:0] address, output bit [31:0] data, output bit [1:0] response);
    access (0, address, 0, 0, data, response);
  endtask

  function automatic int pick_delay(bit no_delay);
    return no_delay ? 0 : $urandom_range(max_delay);
  endfunction

  initial begin
    awvalid = 0;
    wvalid  = 0;
    bready  = 0;
    arvalid = 0;
    rready  = 0;
    awaddr  = 0;
    araddr  = 0;
    wdata   = 0;
    wstrb   = 0;
  end

  always @(posedge clk) begin
    // Only a request marked no_delay may start in the last reset cycle, so
    // that its valid is seen in the first cycle after reset
    if (rst && !(rst_last && !active && requests.size() != 0 && requests[0].no_delay)) begin
      awvalid <= 0;
      wvalid  <= 0;
      arvalid <= 0;
      bready  <= 0;
      rready  <= 0;
      if (active) begin
        tb_error($sformatf("axil access to %05h cut by core reset", current.address));
        current.response = 2'b11;
        results[current.id] = current;
        active = 0;
      end
    end else begin
      if (!active && requests.size() != 0) begin
        current = requests.pop_front();
        active = 1;
        address_done = 0;
        data_done = !current.write;
        address_wait = pick_delay(current.no_delay);
        data_wait = pick_delay(current.no_delay);
        wait_cycles = 0;
      end

      if (active) begin
        wait_cycles++;
        if (wait_cycles > timeout_cycles) begin
          tb_error(
              $sformatf(
              "axil %s of %05h got no response", current.write ? "write" : "read", current.address
              ));
          current.response = 2'b11;
          results[current.id] = current;
          active = 0;
          awvalid <= 0;
          wvalid  <= 0;
          arvalid <= 0;
        end
      end

      if (active && current.write) begin
        // Address and data channels
        if (!address_done) begin
          if (awvalid && awready) begin
            address_done = 1;
            awvalid <= 0;
          end else if (!awvalid) begin
            if (address_wait == 0) begin
              awvalid <= 1;
              awaddr  <= current.address;
            end else address_wait--;
          end
        end
        if (!data_done) begin
          if (wvalid && wready) begin
            data_done = 1;
            wvalid <= 0;
          end else if (!wvalid) begin
            if (data_wait == 0) begin
              wvalid <= 1;
              wdata  <= current.data;
              wstrb  <= current.strobe;
            end else data_wait--;
          end
        end

        // Response
        if (bvalid && bready) begin
          if (!(address_done && data_done)) tb_error("axil write response before its transfers");
          current.response = bresp;
          results[current.id] = current;
          active = 0;
          bready <= 0;
        end else begin
          bready <= $urandom_range(99) >= ready_stall_percent;
        end
      end else if (active) begin
        if (!address_done) begin
          if (arvalid && arready) begin
            address_done = 1;
            arvalid <= 0;
          end else if (!arvalid) begin
            if (address_wait == 0) begin
              arvalid <= 1;
              araddr  <= current.address;
            end else address_wait--;
          end
        end
        if (rvalid && rready) begin
          if (!address_done) tb_error("axil read data before its address");
          current.response = rresp;
          current.data = rdata;
          results[current.id] = current;
          active = 0;
          rready <= 0;
        end else begin
          rready <= $urandom_range(99) >= ready_stall_percent;
        end
      end else begin
        bready <= 0;
        rready <= 0;
      end
    end
  end

endmodule
