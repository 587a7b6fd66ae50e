// Loader proof wrapper

module oph_formal_load
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_REDUCED
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_start,
  input  logic [ AXI_ADDR_W-1:0] i_start_addr,
  input  logic                   i_pipe_idle,
  input  logic                   i_dram_arready,
  input  logic                   i_dram_rvalid,
  input  logic [ AXI_DATA_W-1:0] i_dram_rdata,
  input  logic [            1:0] i_dram_rresp,
  input  logic                   i_dram_rlast,
  input  logic [NUM_ENGINES-1:0] i_readback_done,
  input  logic [NUM_ENGINES-1:0] i_readback_mismatch,
  input  logic [NUM_ENGINES-1:0] i_readback_parity_err,
  output logic                   o_ingest_closed,
  output logic                   o_burst_open,
  output logic                   o_burst_last,
  output logic                   o_dram_rready
);

  localparam int OUTSTANDING_W = $clog2(AXI_MAX_OUTSTANDING + 1) + 1;
  localparam int BURST_BEAT_W = $clog2(AXI_BURST_BEATS);

  // Loader states in declaration order
  // The proof front end does not reach enumeration constants inside an
  // instance, so the state register is compared with its encoding.
  localparam int STATE_W = 3;
  localparam logic [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam logic [STATE_W-1:0] STATE_WAIT_CLOSED = 3'd1;
  localparam logic [STATE_W-1:0] STATE_FETCH = 3'd3;
  localparam logic [STATE_W-1:0] STATE_READBACK = 3'd4;

  logic load_request;
  logic model_valid;
  logic busy;
  logic done;
  logic error;
  load_error_e error_code;
  logic [31:0] crc;
  logic [31:0] cycles;
  logic start_ignored;
  logic dram_arvalid;
  logic [AXI_ID_W-1:0] dram_arid;
  logic [AXI_ADDR_W-1:0] dram_araddr;
  logic [7:0] dram_arlen;
  logic [2:0] dram_arsize;
  logic [1:0] dram_arburst;
  logic load_clear;
  logic load_we;
  load_section_e load_section;
  logic [LEVEL_W-1:0] load_level;
  model_addr_t load_addr;
  logic [load_data_width(NUM_LANES)-1:0] load_data;
  logic readback_start;

  oph_load #(
    .NUM_LANES(NUM_LANES)
  ) u_load (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_start              (i_start),
    .i_start_addr         (i_start_addr),
    .o_load_request       (load_request),
    .i_ingest_closed      (o_ingest_closed),
    .i_pipe_idle          (i_pipe_idle),
    .o_model_valid        (model_valid),
    .o_busy               (busy),
    .o_done               (done),
    .o_error              (error),
    .o_error_code         (error_code),
    .o_crc                (crc),
    .o_cycles             (cycles),
    .o_start_ignored      (start_ignored),
    .o_dram_arvalid       (dram_arvalid),
    .i_dram_arready       (i_dram_arready),
    .o_dram_arid          (dram_arid),
    .o_dram_araddr        (dram_araddr),
    .o_dram_arlen         (dram_arlen),
    .o_dram_arsize        (dram_arsize),
    .o_dram_arburst       (dram_arburst),
    .i_dram_rvalid        (i_dram_rvalid),
    .o_dram_rready        (o_dram_rready),
    .i_dram_rid           ('0),
    .i_dram_rdata         (i_dram_rdata),
    .i_dram_rresp         (i_dram_rresp),
    .i_dram_rlast         (i_dram_rlast),
    .o_load_clear         (load_clear),
    .o_load_we            (load_we),
    .o_load_section       (load_section),
    .o_load_level         (load_level),
    .o_load_addr          (load_addr),
    .o_load_data          (load_data),
    .o_readback_start     (readback_start),
    .i_readback_done      (i_readback_done),
    .i_readback_mismatch  (i_readback_mismatch),
    .i_readback_parity_err(i_readback_parity_err)
  );

  // Close the ingest a cycle after the request, as the ingest does
  logic closed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      closed_r <= 1'b0;
    end else begin
      closed_r <= load_request;
    end
  end

  assign o_ingest_closed = closed_r;

  // Drained once the pipeline was idle with the ingest closed
  logic drained_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_r <= 1'b0;
    end else if (!load_request) begin
      drained_r <= 1'b0;
    end else if (closed_r && i_pipe_idle) begin
      drained_r <= 1'b1;
    end
  end

  // Bursts requested and beats returned
  logic ar_fire;
  logic r_fire;
  logic burst_end;
  logic [OUTSTANDING_W-1:0] open_r;
  logic [BURST_BEAT_W-1:0] beat_r;

  assign ar_fire = dram_arvalid && i_dram_arready;
  assign r_fire = i_dram_rvalid && o_dram_rready;
  assign burst_end = r_fire && i_dram_rlast;
  assign o_burst_open = (open_r != '0);
  assign o_burst_last = (beat_r == BURST_BEAT_W'(AXI_BURST_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
      beat_r <= '0;
    end else begin
      open_r <= open_r + OUTSTANDING_W'(ar_fire) - OUTSTANDING_W'(burst_end);
      if (r_fire) begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  // Loads started and ends owed
  logic busy_r;
  logic start_taken;
  logic start_refused;
  logic [1:0] ends_owed_r;
  logic ar_stalled_r;
  logic [AXI_ADDR_W-1:0] araddr_r;

  // A start is taken when the loader is free, which includes the cycle of an end pulse
  assign start_taken   = i_start && busy && (!busy_r || done || error);
  assign start_refused = i_start && !busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      ends_owed_r <= '0;
      ar_stalled_r <= 1'b0;
    end else begin
      busy_r <= busy;
      ends_owed_r <= ends_owed_r + 2'(start_taken) + 2'(start_refused) - 2'(done || error);
      ar_stalled_r <= dram_arvalid && !i_dram_arready;
    end
  end

  always_ff @(posedge i_clk) begin
    araddr_r <= dram_araddr;
  end

  // Loader state as its encoding
  logic [STATE_W-1:0] state;

  assign state = STATE_W'(u_load.state_r);

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Pipeline stays idle once drained behind a closed ingest
  idle_kept_m :
  assume property (@(posedge i_clk) !i_rst_n || !drained_r || i_pipe_idle);

  // DRAM returns 16-beat bursts only for requested reads
  read_open_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_dram_rvalid || o_burst_open);

  read_last_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_dram_rvalid || i_dram_rlast == o_burst_last);

  // Both engines finish their readback together
  readback_pair_m :
  assume property (@(posedge i_clk) (i_readback_done == '0) || (i_readback_done == '1));

  // Model memories are written only after the pipeline drained behind a closed ingest
  ownership_p :
  assert property (@(posedge i_clk) !i_rst_n || !(load_we || load_clear || readback_start) ||
                   (drained_r && load_request && !model_valid));

  // The ingest stays closed for the whole load
  request_p :
  assert property (@(posedge i_clk) !i_rst_n || busy == load_request);

  // Exactly one end pulse per start
  one_end_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (!(done && error) && ends_owed_r <= 2'd1 &&
                    (!(done || error) || ends_owed_r == 2'd1)));

  load_end_p :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r || busy || done || error);

  // Read requests hold until taken and stay within the outstanding limit
  ar_held_p :
  assert property (@(posedge i_clk) !i_rst_n || !ar_stalled_r ||
                   (dram_arvalid && dram_araddr == araddr_r));

  outstanding_p :
  assert property (@(posedge i_clk) !i_rst_n || 32'(open_r) <= AXI_MAX_OUTSTANDING);

  // Strengthen the induction
  outstanding_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (32'(u_load.outstanding_r) == 32'(open_r) + 32'(dram_arvalid) +
                    32'(u_load.burst_done) &&
                    32'(u_load.outstanding_r) <= AXI_MAX_OUTSTANDING &&
                    u_load.burst_beat_r == beat_r - BURST_BEAT_W'(u_load.beat_valid_r) &&
                    (!u_load.beat_valid_r ||
                     u_load.beat_last_r ==
                     (u_load.burst_beat_r == BURST_BEAT_W'(AXI_BURST_BEATS - 1)))));

  state_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_load.fetch_r == (state == STATE_FETCH) &&
                    u_load.busy_r == (state != STATE_IDLE) && 32'(state) <= 32'(STATE_READBACK) &&
                    ends_owed_r == 2'(u_load.busy_r) + 2'(done || error) &&
                    (state == STATE_FETCH ||
                     (u_load.outstanding_r == '0 && !dram_arvalid && beat_r == '0 &&
                      !u_load.beat_valid_r))));

  drain_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((state == STATE_IDLE || state == STATE_WAIT_CLOSED || closed_r) &&
                    (!(state == STATE_FETCH || state == STATE_READBACK) ||
                     (drained_r && !model_valid)) &&
                    (!load_clear || state == STATE_FETCH)));

  // Reachability of the checked events
  write_c :
  cover property (@(posedge i_clk) i_rst_n && load_we);

  ended_c :
  cover property (@(posedge i_clk) i_rst_n && error && busy_r && !busy);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Pipeline stays idle once drained behind a closed ingest
  idle_kept_m :
  assume property (drained_r |-> i_pipe_idle);

  // DRAM returns 16-beat bursts only for requested reads
  read_open_m :
  assume property (i_dram_rvalid |-> o_burst_open && i_dram_rlast == o_burst_last);

  readback_pair_m :
  assume property (i_readback_done == '0 || i_readback_done == '1);

  // Model memories are written only after the pipeline drained behind a closed ingest
  ownership_p :
  assert property (load_we || load_clear || readback_start |->
                   drained_r && load_request && !model_valid)
  else $error("oph_formal_load: model written while the pipeline may hold events");

  // The ingest stays closed for the whole load
  request_p :
  assert property (busy |-> load_request)
  else $error("oph_formal_load: busy without a load request");

  // Exactly one end pulse per start
  one_end_p :
  assert property (done || error |-> !(done && error) && ends_owed_r == 2'd1)
  else $error("oph_formal_load: end pulse with %0d ends owed", ends_owed_r);

  load_end_p :
  assert property (i_rst_n && busy && !i_start |=> busy || done || error)
  else $error("oph_formal_load: load ended without a pulse");

  // Read requests hold until taken and stay within the outstanding limit
  ar_held_p :
  assert property (i_rst_n && (dram_arvalid && !i_dram_arready) |=> dram_arvalid && $stable(
      dram_araddr
  ))
  else $error("oph_formal_load: ARVALID or ARADDR moved before ARREADY");

  outstanding_p :
  assert property (32'(open_r) <= AXI_MAX_OUTSTANDING)
  else $error("oph_formal_load: %0d bursts outstanding", open_r);
`endif

endmodule
