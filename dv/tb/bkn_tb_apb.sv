// APB4 manager driver

module bkn_tb_apb
  import bkn_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    output logic                      o_psel,
    output logic                      o_penable,
    output logic                      o_pwrite,
    output logic [APB_ADDR_WIDTH-1:0] o_paddr,
    output logic [              31:0] o_pwdata,
    output logic [               3:0] o_pstrb,
    output logic [               2:0] o_pprot,
    input  logic [              31:0] i_prdata,
    input  logic                      i_pready,
    input  logic                      i_pslverr
);

  import bkn_tb_pkg::*;

  typedef struct {
    bit                        write;
    logic [APB_ADDR_WIDTH-1:0] address;
    logic [31:0]               wdata;
    logic [3:0]                strobes;
  } request_t;

  typedef enum {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_state_e;

  // The block never inserts wait states, so a low PREADY is an error unless allowed
  bit allow_wait_states = 0;
  int unsigned wait_limit = 16;
  int unsigned accesses = 0;

  // Queued accesses wait while this is set, so that a test can place a setup phase in the clock
  // after an event that it sees at a falling edge
  bit hold_start = 0;

  // Requests from the test, completed in order by the bus process
  request_t requests[$];
  longint unsigned issued = 0;
  longint unsigned completed = 0;
  logic [31:0] result_data[longint unsigned];
  bit result_error[longint unsigned];
  bus_state_e bus_state = BUS_IDLE;
  int unsigned waits = 0;

  function automatic void drive_setup();
    o_psel <= 1'b1;
    o_penable <= 1'b0;
    o_pwrite <= requests[0].write;
    o_paddr <= requests[0].address;
    o_pwdata <= requests[0].write ? requests[0].wdata : 32'h0;
    o_pstrb <= requests[0].write ? requests[0].strobes : 4'h0;
    o_pprot <= 3'b000;
    bus_state = BUS_SETUP;
    waits = 0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (bus_state != BUS_IDLE) fail("apb", "access in progress during reset");
      bus_state = BUS_IDLE;
      o_psel <= 1'b0;
      o_penable <= 1'b0;
    end else begin
      case (bus_state)
        BUS_SETUP: begin
          o_penable <= 1'b1;
          bus_state = BUS_ACCESS;
        end
        BUS_ACCESS: begin
          if (i_pready || waits >= wait_limit) begin
            if (!i_pready) fail("apb", $sformatf("access to 0x%03h never completed", o_paddr));
            completed++;
            result_data[completed]  = i_prdata;
            result_error[completed] = i_pslverr;
            accesses++;
            void'(requests.pop_front());
            o_psel <= 1'b0;
            o_penable <= 1'b0;
            bus_state = BUS_IDLE;
          end else begin
            waits++;
            if (!allow_wait_states)
              fail("apb", $sformatf("PREADY low in the access phase of 0x%03h", o_paddr));
          end
        end
        default: ;
      endcase
      if (bus_state == BUS_IDLE && requests.size() != 0 && !hold_start) drive_setup();
    end
  end

  // Queue one access and return its ticket; the result stays in result_data for the caller
  function automatic longint unsigned post(input bit write,
                                           input logic [APB_ADDR_WIDTH-1:0] address,
                                           input logic [31:0] wdata,
                                           input logic [3:0] strobes = 4'hf);
    request_t request;
    request.write   = write;
    request.address = address;
    request.wdata   = wdata;
    request.strobes = strobes;
    requests.push_back(request);
    return ++issued;
  endfunction

  // Wait for a queued access to complete and take its result
  task automatic collect(input longint unsigned ticket, output logic [31:0] rdata,
                         output bit error);
    while (completed < ticket) @(posedge i_clk);
    rdata = result_data[ticket];
    error = result_error[ticket];
    result_data.delete(ticket);
    result_error.delete(ticket);
  endtask

  // One access; returns once it has completed
  task automatic access (input bit write, input logic [APB_ADDR_WIDTH-1:0] address,
                         input logic [31:0] wdata, input logic [3:0] strobes,
                         output logic [31:0] rdata, output bit error);
    collect(post(write, address, wdata, strobes), rdata, error);
  endtask

  task automatic write(input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] data,
                       output bit error);
    logic [31:0] unused;
    access (1, address, data, 4'hf, unused, error);
  endtask

  task automatic write_strobed(input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] data,
                               input logic [3:0] strobes, output bit error);
    logic [31:0] unused;
    access (1, address, data, strobes, unused, error);
  endtask

  task automatic read(input logic [APB_ADDR_WIDTH-1:0] address, output logic [31:0] data,
                      output bit error);
    access (0, address, 32'h0, 4'h0, data, error);
  endtask

  // Accesses that must succeed
  task automatic write_ok(input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] data);
    bit error;
    write(address, data, error);
    if (error) fail("apb", $sformatf("write of 0x%08h to 0x%03h returned PSLVERR", data, address));
  endtask

  task automatic read_ok(input logic [APB_ADDR_WIDTH-1:0] address, output logic [31:0] data);
    bit error;
    read(address, data, error);
    if (error) fail("apb", $sformatf("read of 0x%03h returned PSLVERR", address));
  endtask

endmodule
