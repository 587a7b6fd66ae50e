// Record stream sink

module oph_tb_sink
  import oph_pkg::*;
(
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  longint                   i_cycle,
  input  logic                     i_tvalid,
  output logic                     o_tready,
  input  logic   [AXIS_DATA_W-1:0] i_tdata,
  input  logic                     i_tlast
);

  localparam int MODE_READY = 0;
  localparam int MODE_RANDOM = 1;
  localparam int MODE_LONG_STALLS = 2;
  localparam int MODE_STOPPED = 3;
  localparam int MODE_CREDIT = 4;

  // Settings of the tests
  int mode = MODE_READY;
  int ready_percent = 50;
  longint stall_cycles = 500;
  longint stall_period = 800;
  int credit = 0;

  int beat = 0;
  int beats = 0;
  int stalled_cycles = 0;
  int errors = 0;
  logic held = 1'b0;
  logic [AXIS_DATA_W-1:0] held_data;
  logic held_last;

  initial o_tready = 1'b1;

  task automatic set_mode(input int new_mode);
    mode = new_mode;
  endtask

  always @(posedge i_clk) begin
    // Beat taken
    if (i_rst_n && i_tvalid && o_tready) begin
      if (i_tlast != (beat == RECORD_BEATS - 1)) begin
        $error("sink: TLAST %0d on record beat %0d at cycle %0d", i_tlast, beat, i_cycle);
        errors++;
      end
      beat = i_tlast ? 0 : (beat + 1) % RECORD_BEATS;
      beats++;
      if (mode == MODE_CREDIT && credit > 0) credit--;
    end
    if (!i_rst_n) beat = 0;

    // A stalled beat stays on the bus unchanged
    if (i_rst_n && held) begin
      if (!i_tvalid || i_tdata !== held_data || i_tlast !== held_last) begin
        $error("sink: stalled record beat changed at cycle %0d", i_cycle);
        errors++;
      end
    end
    held = i_rst_n && i_tvalid && !o_tready;
    held_data = i_tdata;
    held_last = i_tlast;
    if (i_tvalid && !o_tready) stalled_cycles++;

    // Ready pattern
    case (mode)
      MODE_READY: o_tready <= 1'b1;
      MODE_RANDOM: o_tready <= ($urandom_range(99) < ready_percent);
      MODE_LONG_STALLS: o_tready <= ((i_cycle % stall_period) >= stall_cycles);
      MODE_CREDIT: o_tready <= (credit > 0);
      MODE_STOPPED: o_tready <= 1'b0;
      default: begin
        $error("sink: unknown mode %0d", mode);
        errors++;
        o_tready <= 1'b0;
      end
    endcase
  end

endmodule
