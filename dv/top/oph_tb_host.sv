// AXI4-Lite host

module oph_tb_host
  import oph_pkg::*;
(
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  longint                  i_cycle,
  output logic                    o_awvalid,
  input  logic                    i_awready,
  output logic   [CSR_ADDR_W-1:0] o_awaddr,
  output logic                    o_wvalid,
  input  logic                    i_wready,
  output logic   [CSR_DATA_W-1:0] o_wdata,
  output logic   [           3:0] o_wstrb,
  input  logic                    i_bvalid,
  output logic                    o_bready,
  input  logic   [           1:0] i_bresp,
  output logic                    o_arvalid,
  input  logic                    i_arready,
  output logic   [CSR_ADDR_W-1:0] o_araddr,
  input  logic                    i_rvalid,
  output logic                    o_rready,
  input  logic   [CSR_DATA_W-1:0] i_rdata,
  input  logic   [           1:0] i_rresp
);

  timeunit 1ps; timeprecision 1ps;

  localparam int MODE_RANDOM = -1;
  localparam int MODE_TOGETHER = 0;
  localparam int MODE_ADDRESS_FIRST = 1;
  localparam int MODE_DATA_FIRST = 2;
  // A read is taken up this long after the time step of its post, when every process woken in
  // that step has posted, so that RREADY is assigned once in each clock cycle.
  localparam int DRIVE_SKEW_PS = 1;

  // Settings of the tests
  int write_mode = MODE_RANDOM;
  int max_delay = 3;
  int max_ready_delay = 2;
  int timeout = 2000;

  // Requests served one at a time per channel, so each call site stays small
  int write_posted = 0;
  int write_served = 0;
  logic [CSR_ADDR_W-1:0] write_address_q[$];
  logic [CSR_DATA_W-1:0] write_data_q[$];
  logic [3:0] write_strobe_q[$];
  longint write_launch_q[$];
  int write_mode_q[$];
  logic [1:0] write_response_r[int];
  longint write_cycle_r[int];
  int read_posted = 0;
  int read_served = 0;
  logic [CSR_ADDR_W-1:0] read_address_q[$];
  longint read_launch_q[$];
  logic [CSR_DATA_W-1:0] read_data_r[int];
  logic [1:0] read_response_r[int];
  longint read_cycle_r[int];

  // Callers block on these events, not on wait() of the counts, because every inlined wait()
  // adds a trigger that Verilator schedules at great cost
  event write_done;
  event read_done;
  int writes = 0;
  int reads = 0;
  int errors = 0;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_rready  = 1'b0;
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge i_clk);
  endtask

  task automatic wait_until(input longint cycle);
    while (i_cycle < cycle) @(posedge i_clk);
  endtask

  // Wait until the next edge is that of the given cycle, from a skew after an edge, where
  // i_cycle already counts that edge
  task automatic wait_launch(input longint cycle);
    if (i_cycle < cycle) begin
      @(posedge i_clk);
      wait_until(cycle - 1);
    end
  endtask

  task automatic timed_out(input string what);
    $error("host: %s timed out at cycle %0d", what, i_cycle);
    errors++;
  endtask

  // Write with address and data in the chosen order; launch >= 0 puts both on the bus for
  // the edge of that cycle
  task automatic do_write(input logic [CSR_ADDR_W-1:0] address, input logic [CSR_DATA_W-1:0] data,
                          input logic [3:0] strobe, output logic [1:0] response,
                          output longint bvalid_cycle, input longint launch = -1,
                          input int mode = -2);
    int chosen;
    int delay;
    int ready_delay;
    int waited;
    int waited_address;
    int waited_data;
    chosen = (mode != -2) ? mode : write_mode;
    if (chosen == MODE_RANDOM) chosen = $urandom_range(2);
    delay = (max_delay > 0) ? $urandom_range(max_delay) + 1 : 1;
    ready_delay = (max_ready_delay > 0) ? $urandom_range(max_ready_delay) : 0;
    if (launch >= 0) begin
      chosen = MODE_TOGETHER;
      ready_delay = 0;
      wait_until(launch - 1);
    end
    fork
      begin
        if (chosen == MODE_DATA_FIRST) wait_cycles(delay);
        o_awvalid <= 1'b1;
        o_awaddr  <= address;
        waited_address = 0;
        do begin
          @(posedge i_clk);
          waited_address++;
        end while (!i_awready && waited_address < timeout);
        if (waited_address >= timeout) timed_out("AWREADY");
        o_awvalid <= 1'b0;
        o_awaddr  <= CSR_ADDR_W'($urandom);
      end
      begin
        if (chosen == MODE_ADDRESS_FIRST) wait_cycles(delay);
        o_wvalid <= 1'b1;
        o_wdata  <= data;
        o_wstrb  <= strobe;
        waited_data = 0;
        do begin
          @(posedge i_clk);
          waited_data++;
        end while (!i_wready && waited_data < timeout);
        if (waited_data >= timeout) timed_out("WREADY");
        o_wvalid <= 1'b0;
        o_wdata  <= $urandom;
      end
    join

    // Response, ready now or after a delay
    if (ready_delay == 0) o_bready <= 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!i_bvalid && waited < timeout);
    if (waited >= timeout) timed_out("BVALID");
    bvalid_cycle = i_cycle;
    if (ready_delay > 0) begin
      wait_cycles(ready_delay - 1);
      o_bready <= 1'b1;
      @(posedge i_clk);
      if (!i_bvalid) begin
        $error("host: BVALID dropped before BREADY at cycle %0d", i_cycle);
        errors++;
      end
    end
    response = i_bresp;
    o_bready <= 1'b0;
    writes++;
  endtask

  // Read; launch >= 0 puts the address on the bus for the edge of that cycle
  // The read starts a skew after an edge and leaves RREADY high at its end, for the server to
  // assign next.
  task automatic do_read(input logic [CSR_ADDR_W-1:0] address, output logic [CSR_DATA_W-1:0] data,
                         output logic [1:0] response, output longint rvalid_cycle,
                         input longint launch = -1);
    int ready_delay;
    int waited;
    ready_delay = (max_ready_delay > 0) ? $urandom_range(max_ready_delay) : 0;
    if (launch >= 0) begin
      ready_delay = 0;
      wait_launch(launch);
    end
    o_arvalid <= 1'b1;
    o_araddr  <= address;
    o_rready  <= (ready_delay == 0);
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!i_arready && waited < timeout);
    if (waited >= timeout) timed_out("ARREADY");
    o_arvalid <= 1'b0;
    o_araddr  <= CSR_ADDR_W'($urandom);

    // Data, ready now or after a delay
    waited = 0;
    do begin
      @(posedge i_clk);
      waited++;
    end while (!i_rvalid && waited < timeout);
    if (waited >= timeout) timed_out("RVALID");
    rvalid_cycle = i_cycle;
    if (!o_rready) begin
      wait_cycles(ready_delay - 1);
      o_rready <= 1'b1;
      @(posedge i_clk);
      if (!i_rvalid) begin
        $error("host: RVALID dropped before RREADY at cycle %0d", i_cycle);
        errors++;
      end
    end
    data = i_rdata;
    response = i_rresp;
    reads++;
  endtask

  task automatic write(input logic [CSR_ADDR_W-1:0] address, input logic [CSR_DATA_W-1:0] data,
                       input logic [3:0] strobe, output logic [1:0] response,
                       output longint bvalid_cycle, input longint launch = -1, input int mode = -2);
    int ticket;
    ticket = write_posted;
    write_address_q.push_back(address);
    write_data_q.push_back(data);
    write_strobe_q.push_back(strobe);
    write_launch_q.push_back(launch);
    write_mode_q.push_back(mode);
    write_posted++;
    while (write_served <= ticket) @(write_done);
    response = write_response_r[ticket];
    bvalid_cycle = write_cycle_r[ticket];
    write_response_r.delete(ticket);
    write_cycle_r.delete(ticket);
  endtask

  task automatic read(input logic [CSR_ADDR_W-1:0] address, output logic [CSR_DATA_W-1:0] data,
                      output logic [1:0] response, output longint rvalid_cycle,
                      input longint launch = -1);
    int ticket;
    ticket = read_posted;
    read_address_q.push_back(address);
    read_launch_q.push_back(launch);
    read_posted++;
    while (read_served <= ticket) @(read_done);
    data = read_data_r[ticket];
    response = read_response_r[ticket];
    rvalid_cycle = read_cycle_r[ticket];
    read_data_r.delete(ticket);
    read_response_r.delete(ticket);
    read_cycle_r.delete(ticket);
  endtask

  // Write channel server
  initial begin
    logic [1:0] response;
    longint when;
    forever begin
      wait (write_posted > write_served);
      do_write(write_address_q.pop_front(), write_data_q.pop_front(), write_strobe_q.pop_front(),
               response, when, write_launch_q.pop_front(), write_mode_q.pop_front());
      write_response_r[write_served] = response;
      write_cycle_r[write_served] = when;
      write_served++;
      ->write_done;
    end
  end

  // Read channel server
  initial begin
    logic [CSR_DATA_W-1:0] data;
    logic [1:0] response;
    longint when;
    forever begin
      wait (read_posted > read_served);
      #(DRIVE_SKEW_PS);
      do_read(read_address_q.pop_front(), data, response, when, read_launch_q.pop_front());
      read_data_r[read_served] = data;
      read_response_r[read_served] = response;
      read_cycle_r[read_served] = when;
      read_served++;
      ->read_done;

      // Drop RREADY unless the next read was posted in the step of the last edge
      #(DRIVE_SKEW_PS);
      if (read_posted == read_served) o_rready <= 1'b0;
    end
  end

endmodule
