// DRAM read slave

module oph_tb_dram
  import oph_pkg::*;
#(
  parameter int READ_LATENCY = 300,
  parameter int MAX_OUTSTANDING = 64,
  parameter int MEM_BEATS_LOG2 = 19
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  longint                  i_cycle,
  input  logic                    i_arvalid,
  output logic                    o_arready,
  input  logic   [  AXI_ID_W-1:0] i_arid,
  input  logic   [AXI_ADDR_W-1:0] i_araddr,
  input  logic   [           7:0] i_arlen,
  input  logic   [           2:0] i_arsize,
  input  logic   [           1:0] i_arburst,
  output logic                    o_rvalid,
  input  logic                    i_rready,
  output logic   [  AXI_ID_W-1:0] o_rid,
  output logic   [AXI_DATA_W-1:0] o_rdata,
  output logic   [           1:0] o_rresp,
  output logic                    o_rlast
);

  localparam int MEM_BEATS = 1 << MEM_BEATS_LOG2;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BYTES = 4096;

  logic [AXI_DATA_W-1:0] mem[MEM_BEATS];

  // Settings of the tests
  int latency = READ_LATENCY;
  bit window_on = 0;
  longint window_base = 0;
  longint window_bytes = 0;
  longint error_address = -1;
  int error_beat = 0;
  int gap_percent = 0;
  int ready_percent = 100;

  // Bursts accepted and not yet returned
  longint burst_address[$];
  longint burst_due[$];
  int beat = 0;
  int outstanding = 0;

  // Statistics
  int max_outstanding = 0;
  int bursts = 0;
  int beats_returned = 0;
  int errors = 0;
  longint first_request_cycle = -1;

  initial begin
    o_arready = 1'b0;
    o_rvalid = 1'b0;
    o_rid = '0;
    o_rdata = '0;
    o_rresp = '0;
    o_rlast = 1'b0;
  end

  function automatic int beat_index(input longint address);
    return int'((address / BEAT_BYTES) % MEM_BEATS);
  endfunction

  task automatic load_hex(input string path, input longint base, input int beats);
    int first;
    first = beat_index(base);
    if (first + beats > MEM_BEATS) begin
      $fatal(1, "dram: image of %0d beats at 0x%0h does not fit", beats, base);
    end
    $readmemh(path, mem, first, first + beats - 1);
  endtask

  task automatic set_window(input longint base, input longint bytes);
    window_on = 1;
    window_base = base;
    window_bytes = bytes;
  endtask

  task automatic clear_stats();
    max_outstanding = 0;
    bursts = 0;
    beats_returned = 0;
    first_request_cycle = -1;
  endtask

  function automatic bit idle();
    return burst_address.size() == 0 && !o_rvalid;
  endfunction

  // Request checks
  task automatic check_request();
    longint address;
    address = longint'(i_araddr);
    if (i_arid != '0 || i_arlen != 8'd15 || i_arsize != 3'd4 || i_arburst != 2'd1) begin
      $error("dram: request id %0d len %0d size %0d burst %0d at cycle %0d", i_arid, i_arlen,
             i_arsize, i_arburst, i_cycle);
      errors++;
    end
    if (address % (AXI_BURST_BEATS * BEAT_BYTES) != 0) begin
      $error("dram: burst address 0x%0h not 256-byte aligned", address);
      errors++;
    end
    if ((address % PAGE_BYTES) + (longint'(i_arlen) + 1) * BEAT_BYTES > PAGE_BYTES) begin
      $error("dram: burst at 0x%0h crosses a 4 KB boundary", address);
      errors++;
    end
    if (window_on && (address < window_base || address >= window_base + window_bytes)) begin
      $error("dram: burst at 0x%0h outside the image at 0x%0h", address, window_base);
      errors++;
    end
  endtask

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_address.delete();
      burst_due.delete();
      beat = 0;
      outstanding = 0;
      o_arready <= 1'b0;
      o_rvalid  <= 1'b0;
      o_rlast   <= 1'b0;
    end else begin
      // Read data beat taken
      if (o_rvalid && i_rready) begin
        beats_returned++;
        if (beat == AXI_BURST_BEATS - 1) begin
          void'(burst_address.pop_front());
          void'(burst_due.pop_front());
          beat = 0;
          outstanding--;
        end else begin
          beat++;
        end
      end

      // RREADY must stay high while a read is outstanding
      if (outstanding > 0 && !i_rready) begin
        $error("dram: RREADY low with %0d reads outstanding at cycle %0d", outstanding, i_cycle);
        errors++;
      end

      // Read request taken
      if (i_arvalid && o_arready) begin
        check_request();
        burst_address.push_back(longint'(i_araddr));
        burst_due.push_back(i_cycle + latency - 1);
        outstanding++;
        bursts++;
        if (first_request_cycle < 0) first_request_cycle = i_cycle;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end

      // Present the next beat of the oldest burst that is due
      if (burst_address.size() > 0 && burst_due[0] <= i_cycle
          && (o_rvalid && !i_rready || $urandom_range(
          99
        ) >= gap_percent)) begin
        o_rvalid <= 1'b1;
        o_rid <= '0;
        o_rdata <= mem[beat_index(burst_address[0])+beat];
        o_rresp <= (burst_address[0] == error_address && beat == error_beat) ? 2'd2 : 2'd0;
        o_rlast <= (beat == AXI_BURST_BEATS - 1);
      end else begin
        o_rvalid <= 1'b0;
        o_rdata  <= {$urandom, $urandom, $urandom, $urandom};
        o_rlast  <= 1'b0;
      end
      o_arready <= (burst_address.size() < MAX_OUTSTANDING - 1) && ($urandom_range(
        99
      ) < ready_percent);
    end
  end

  // Request held until taken
  property p_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) i_arvalid && !o_arready |=> i_arvalid && $stable(
      i_araddr
    );
  endproperty

  // No burst crosses a 4 KB page
  property p_no_page_cross;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid |-> ({1'b0, i_araddr[11:0]} + ({5'd0, i_arlen} + 13'd1) * 13'd16) <= 13'd4096;
  endproperty

  a_request_stable :
  assert property (p_request_stable)
  else $error("dram: ARVALID or ARADDR changed before ARREADY");
  a_no_page_cross :
  assert property (p_no_page_cross)
  else $error("dram: burst at 0x%0h crosses 4 KB", i_araddr);

endmodule
