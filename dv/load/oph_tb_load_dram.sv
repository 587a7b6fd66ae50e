// DRAM read slave model

module oph_tb_load_dram
  import oph_pkg::*;
#(
  parameter int READ_LATENCY = 300,
  parameter int MAX_BURSTS   = 64,
  parameter int MEMORY_BEATS = 32768
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [AXI_ADDR_W-1:0] i_base,
  input  int                    i_error_burst,
  input  int                    i_ar_stall_percent,
  input  int                    i_r_gap_percent,
  input  logic                  i_arvalid,
  output logic                  o_arready,
  input  logic [  AXI_ID_W-1:0] i_arid,
  input  logic [AXI_ADDR_W-1:0] i_araddr,
  input  logic [           7:0] i_arlen,
  input  logic [           2:0] i_arsize,
  input  logic [           1:0] i_arburst,
  output logic                  o_rvalid,
  input  logic                  i_rready,
  output logic [  AXI_ID_W-1:0] o_rid,
  output logic [AXI_DATA_W-1:0] o_rdata,
  output logic [           1:0] o_rresp,
  output logic                  o_rlast,
  output int                    o_outstanding,
  output int                    o_max_outstanding,
  output int                    o_bursts
);

  localparam int PAGE_BYTES = 4096;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic   [AXI_DATA_W-1:0] memory          [MEMORY_BEATS];
  longint                  burst_beat      [  MAX_BURSTS];
  longint                  burst_ready     [  MAX_BURSTS];
  bit                      burst_error     [  MAX_BURSTS];
  int                      head;
  int                      tail;
  int                      count;
  int                      beat;
  longint                  now;
  int                      max_outstanding;
  int                      bursts;

  assign o_outstanding = count;
  assign o_max_outstanding = max_outstanding;
  assign o_bursts = bursts;

  // Fill the memory from a hex file, one beat a line
  task automatic load_image(input string path);
    $readmemh(path, memory);
    $display("dram: loaded %s", path);
  endtask

  // Clear the statistics
  task automatic clear_stats();
    max_outstanding = 0;
    bursts = 0;
  endtask

  always @(posedge i_clk) begin
    longint offset;
    longint beat_index;
    bit     taken;
    if (!i_rst_n) begin
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_rid <= '0;
      o_rresp <= RESP_OKAY;
      o_rlast <= 1'b0;
      head = 0;
      tail = 0;
      count = 0;
      beat = 0;
      now = 0;
      max_outstanding = 0;
      bursts = 0;
    end else begin
      now++;

      // Accept a burst request
      if (i_arvalid && o_arready) begin
        if (i_arid != '0) $error("dram: ARID %0d, expected 0", i_arid);
        if (i_arlen != 8'(AXI_BURST_BEATS - 1)) $error("dram: ARLEN %0d, expected 15", i_arlen);
        if (i_arsize != 3'd4) $error("dram: ARSIZE %0d, expected 4", i_arsize);
        if (i_arburst != 2'b01) $error("dram: ARBURST %0d, expected INCR", i_arburst);
        if (i_araddr[LOAD_ALIGN_BITS-1:0] != '0) $error("dram: ARADDR 0x%0h not aligned", i_araddr);
        offset = longint'(i_araddr) - longint'(i_base);
        if (offset < 0 || offset + AXI_BURST_BEATS * 16 > longint'(MEMORY_BEATS) * 16) begin
          $error("dram: ARADDR 0x%0h outside the image at 0x%0h", i_araddr, i_base);
        end
        burst_beat[tail] = offset / 16;
        burst_ready[tail] = now + longint'(READ_LATENCY) - 1;
        burst_error[tail] = (offset / (AXI_BURST_BEATS * 16)) == longint'(i_error_burst);
        tail = (tail + 1) % MAX_BURSTS;
        count++;
        bursts++;
        if (count > max_outstanding) max_outstanding = count;
      end

      // Retire the beat taken in this cycle
      taken = o_rvalid && i_rready;
      if (taken) begin
        if (beat == AXI_BURST_BEATS - 1) begin
          beat = 0;
          head = (head + 1) % MAX_BURSTS;
          count--;
        end else begin
          beat++;
        end
      end

      // Present the next beat in order, once its latency has passed
      if (!o_rvalid || taken) begin
        if (count > 0 && burst_ready[head] <= now && $urandom_range(99) >= i_r_gap_percent) begin
          beat_index = burst_beat[head] + longint'(beat);
          o_rvalid <= 1'b1;
          o_rdata  <= (beat_index >= 0 && beat_index < longint'(MEMORY_BEATS)) ? memory[int'(beat_index)] : 'x;
          o_rresp <= burst_error[head] ? RESP_SLVERR : RESP_OKAY;
          o_rlast <= beat == AXI_BURST_BEATS - 1;
        end else begin
          o_rvalid <= 1'b0;
          o_rdata  <= 'x;
          o_rlast  <= 1'b0;
        end
      end

      o_arready <= (count < MAX_BURSTS - 1) && ($urandom_range(99) >= i_ar_stall_percent);
    end
  end

  // A burst never crosses a 4 KB page
  page_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && o_arready |->
      (int'(i_araddr[11:0]) + (int'(i_arlen) + 1) * (1 << i_arsize)) <= PAGE_BYTES);

  // The master keeps a request stable until it is taken
  ar_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(
    i_araddr
  ));

  // The master takes every beat while reads are outstanding
  rready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rvalid |-> i_rready);

  // The master stays within its outstanding limit
  outstanding_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= AXI_MAX_OUTSTANDING);

endmodule
