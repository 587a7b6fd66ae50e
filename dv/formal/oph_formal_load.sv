// Loader proof wrapper

module oph_formal_load
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_REDUCED
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  logic                    i_start,
  input  logic                    i_start_shadow,
  input  logic  [ AXI_ADDR_W-1:0] i_start_addr,
  input  logic                    i_pipe_idle,
  input  bank_t                   i_active_bank,
  input  logic                    i_swap_armed,
  input  logic  [  NUM_BANKS-1:0] i_bank_busy,
  input  logic                    i_dram_arready,
  input  logic                    i_dram_rvalid,
  input  logic  [ AXI_DATA_W-1:0] i_dram_rdata,
  input  logic  [            1:0] i_dram_rresp,
  input  logic                    i_dram_rlast,
  input  logic  [NUM_ENGINES-1:0] i_readback_done,
  input  logic  [NUM_ENGINES-1:0] i_readback_mismatch,
  input  logic  [NUM_ENGINES-1:0] i_readback_ecc_err,
  input  engine_mask_t            i_fenced,
  input  logic  [  NUM_BANKS-1:0] i_release_go,
  output logic                    o_ingest_closed,
  output logic                    o_burst_open,
  output logic                    o_burst_last,
  output logic                    o_dram_rready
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
  localparam logic [STATE_W-1:0] STATE_WAIT_BANK = 3'd5;

  logic load_request;
  logic [NUM_BANKS-1:0] bank_valid;
  bank_t load_bank;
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
  logic [NUM_BANKS-1:0] load_claim;
  logic [NUM_BANKS-1:0] released_r;
  engine_banks_t copy_valid;
  engine_mask_t readback_failed;

  oph_load #(
    .NUM_LANES(NUM_LANES)
  ) u_load (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_start              (i_start),
    .i_start_shadow       (i_start_shadow),
    .i_start_addr         (i_start_addr),
    .o_load_request       (load_request),
    .i_ingest_closed      (o_ingest_closed),
    .i_pipe_idle          (i_pipe_idle),
    .i_active_bank        (i_active_bank),
    .i_swap_armed         (i_swap_armed),
    .i_bank_busy          (i_bank_busy),
    .o_bank_valid         (bank_valid),
    .o_load_bank          (load_bank),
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
    .i_fenced             (i_fenced),
    .o_copy_valid         (copy_valid),
    .o_readback_failed    (readback_failed),
    .i_readback_done      (i_readback_done),
    .i_readback_mismatch  (i_readback_mismatch),
    .i_readback_ecc_err   (i_readback_ecc_err),
    .o_load_claim         (load_claim),
    .i_scrub_released     (released_r)
  );

  // Release a claimed bank as the scrubber does, after i_release_go, and hold the
  // release while the claim that it answers lasts. A release that is late to fall
  // after its claim, as through a pipeline, may stay high while i_release_go does.
  logic [NUM_BANKS-1:0] fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
      fresh_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (released_r[bank]) begin
          released_r[bank] <= (load_claim[bank] && fresh_r[bank]) || i_release_go[bank];
        end else begin
          released_r[bank] <= load_claim[bank] && i_release_go[bank];
        end
        fresh_r[bank] <= load_claim[bank] && (released_r[bank] ? fresh_r[bank] :
                                              i_release_go[bank]);
      end
    end
  end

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

  // A start is taken when the loader is free, which includes the cycle of an end pulse.
  // A misaligned start ends at once, and a start while armed is only ignored.
  assign start_taken   = i_start && busy && (!busy_r || done || error);
  assign start_refused = i_start && !busy && !i_swap_armed;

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

  // Kind and target bank of the load taken last
  logic  shadow_r;
  bank_t target_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= 1'b0;
      target_r <= '0;
    end else if (start_taken) begin
      shadow_r <= i_start_shadow;
      target_r <= i_start_shadow ? !i_active_bank : i_active_bank;
    end
  end

  // Target bank of a background load free of events, seen after its start
  logic bank_quiet_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy || start_taken) begin
      bank_quiet_r <= 1'b0;
    end else if (u_load.busy_r && shadow_r && !i_bank_busy[target_r]) begin
      bank_quiet_r <= 1'b1;
    end
  end

  // Claim owed to the load taken last, from the cycle after its start to its end
  logic [NUM_BANKS-1:0] claim_expected;

  assign claim_expected = (ends_owed_r != '0 && !(done || error)) ? NUM_BANKS'(1) << target_r :
      '0;

  // A release of the target bank still high from an earlier claim
  logic stale_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_taken) begin
      stale_seen_r <= 1'b0;
    end else if (load_claim[target_r] && released_r[target_r] && !fresh_r[target_r]) begin
      stale_seen_r <= 1'b1;
    end
  end

  // Valid banks a cycle back
  logic reset_r;
  logic [NUM_BANKS-1:0] bank_valid_r;

  always_ff @(posedge i_clk) begin
    reset_r <= !i_rst_n;
    bank_valid_r <= bank_valid;
  end

  // A load of the target bank is writing or about to
  logic writing;
  logic [NUM_BANKS-1:0] bank_raised;

  assign writing = (state == STATE_WAIT_BANK) || (state == STATE_FETCH) ||
      (state == STATE_READBACK);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank_raised
    assign bank_raised[bank] = bank_valid[bank] && !bank_valid_r[bank];
  end

  // Load bank over the last two cycles
  bank_t [1:0] bank_past_r;
  logic fetching;

  always_ff @(posedge i_clk) begin
    bank_past_r <= {bank_past_r[0], load_bank};
  end

  assign fetching = (state == STATE_FETCH) || (state == STATE_READBACK);

  // Readback results of the load taken last, as both engines report them
  logic readback_seen_r;
  engine_mask_t mismatch_seen_r;
  engine_mask_t ecc_seen_r;
  engine_mask_t failed_seen;
  engine_mask_t failed_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_taken || start_refused) begin
      readback_seen_r <= 1'b0;
      mismatch_seen_r <= '0;
      ecc_seen_r <= '0;
    end else if (state == STATE_READBACK && i_readback_done != '0) begin
      readback_seen_r <= 1'b1;
      mismatch_seen_r <= i_readback_mismatch;
      ecc_seen_r <= i_readback_ecc_err;
    end
  end

  assign failed_seen = readback_seen_r ? (mismatch_seen_r | ecc_seen_r) : '0;

  // RB_FAIL as the last end showed it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_held_r <= '0;
    end else if (done || error) begin
      failed_held_r <= readback_failed;
    end
  end

  // Outcome of a load that reached its readback, from the engines in service in the end cycle
  logic service_failed;
  load_error_e service_code;

  assign service_failed = (failed_seen & ~i_fenced) != '0;
  assign service_code = ((ecc_seen_r & ~i_fenced) != '0) ? LOAD_ERR_ECC :
      ((mismatch_seen_r & ~i_fenced) != '0) ? LOAD_ERR_READBACK : LOAD_OK;

  // Copies a cycle back
  engine_banks_t copy_valid_r;

  always_ff @(posedge i_clk) begin
    copy_valid_r <= copy_valid;
  end

  // Copies that rose in this cycle, and those that the end of a load may raise
  engine_banks_t copy_raised;
  engine_banks_t copy_allowed;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      copy_raised[engine] = copy_valid[engine] & ~copy_valid_r[engine];
      copy_allowed[engine] = (done && !failed_seen[engine]) ? NUM_BANKS'(1) << target_r : '0;
    end
  end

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

  // The target bank of a background load stays free of events once seen free
  quiet_kept_m :
  assume property (@(posedge i_clk) !i_rst_n || !bank_quiet_r || !i_bank_busy[target_r]);

  // A bank is written only when no event can read it: after the drain behind a
  // closed ingest for a direct load, once free of events for a background load
  ownership_p :
  assert property (@(posedge i_clk) !i_rst_n || !(load_we || load_clear || readback_start) ||
                   (load_bank == target_r && !bank_valid[target_r] &&
                    (shadow_r ? (bank_quiet_r && !load_request) : (drained_r && load_request))));

  // A direct load closes the ingest for its whole span, a background load never
  request_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (load_request == (busy && !(start_taken ? i_start_shadow : shadow_r))));

  // A start is never taken while a swap is armed
  armed_start_p :
  assert property (@(posedge i_clk) !i_rst_n || !(i_start && i_swap_armed) ||
                   busy == u_load.busy_r);

  // The target bank is claimed for the whole load, and nothing reaches it before
  // the scrubber has released it for this claim
  claim_p :
  assert property (@(posedge i_clk) !i_rst_n || load_claim == claim_expected);

  release_p :
  assert property (@(posedge i_clk) !i_rst_n || !(load_we || load_clear || readback_start) ||
                   (released_r[target_r] && fresh_r[target_r]));

  // BANK_VALID of a bank is never set while a load of that bank runs, and rises
  // only with the end of a load of that bank
  bank_valid_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!writing || !bank_valid[target_r]) &&
                    (reset_r || bank_raised == '0 ||
                     (done && bank_raised == (NUM_BANKS'(1) << target_r)))));

  // Exactly one end pulse per start
  one_end_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (!(done && error) && ends_owed_r <= 2'd1 &&
                    (!(done || error) || ends_owed_r == 2'd1)));

  load_end_p :
  assert property (@(posedge i_clk) !i_rst_n || !busy_r || busy || done || error);

  // The load bank is set at least two cycles before each command and holds through it
  bank_settled_p :
  assert property (@(posedge i_clk) !i_rst_n || !(load_we || load_clear || readback_start) ||
                   (load_bank == bank_past_r[0] && load_bank == bank_past_r[1]));

  // Read requests hold until taken and stay within the outstanding limit
  ar_held_p :
  assert property (@(posedge i_clk) !i_rst_n || !ar_stalled_r ||
                   (dram_arvalid && dram_araddr == araddr_r));

  outstanding_p :
  assert property (@(posedge i_clk) !i_rst_n || 32'(open_r) <= AXI_MAX_OUTSTANDING);

  // A copy is valid only in a valid bank, never while its bank is under load,
  // and rises only at the end of a load of its bank whose readback of it was clean
  copy_bank_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((copy_valid[0] & ~bank_valid) == '0 && (copy_valid[1] & ~bank_valid) == '0));

  copy_load_p :
  assert property (@(posedge i_clk) !i_rst_n || !writing ||
                   (!copy_valid[0][target_r] && !copy_valid[1][target_r]));

  copy_raised_p :
  assert property (@(posedge i_clk) !i_rst_n || reset_r ||
                   ((copy_raised[0] & ~copy_allowed[0]) == '0 &&
                    (copy_raised[1] & ~copy_allowed[1]) == '0));

  // A load that succeeds raises the copy of every engine that read back clean
  copy_done_p :
  assert property (@(posedge i_clk) !i_rst_n || !done ||
                   (copy_valid[0][target_r] == !failed_seen[0] &&
                    copy_valid[1][target_r] == !failed_seen[1]));

  // The engines in service in the end cycle decide a load that reached its readback
  service_p :
  assert property (@(posedge i_clk) !i_rst_n || !(done || error) || !readback_seen_r ||
                   (done == !service_failed && error_code == service_code));

  // RB_FAIL names the engines whose readback failed in the last load, and holds between ends
  readback_failed_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (readback_failed == ((done || error) ? failed_seen : failed_held_r)));

  // Strengthen the induction
  bank_history_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!(u_load.busy_r && u_load.release_armed_r) || load_bank == bank_past_r[0]) &&
                    (!fetching || (load_bank == bank_past_r[0] && load_bank == bank_past_r[1]))));

  release_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((fresh_r & ~released_r) == '0 &&
                    (!(u_load.busy_r && u_load.release_armed_r && released_r[target_r]) ||
                     fresh_r[target_r]) &&
                    (!(state == STATE_FETCH || state == STATE_READBACK) ||
                     (released_r[target_r] && fresh_r[target_r] && u_load.release_armed_r))));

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
                    u_load.busy_r == (state != STATE_IDLE) && 32'(state) <= 32'(STATE_WAIT_BANK) &&
                    (state == STATE_IDLE ||
                     (u_load.shadow_r == shadow_r && u_load.load_bank_r == target_r)) &&
                    ends_owed_r == 2'(u_load.busy_r) + 2'(done || error) &&
                    (state == STATE_FETCH ||
                     (u_load.outstanding_r == '0 && !dram_arvalid && beat_r == '0 &&
                      !u_load.beat_valid_r))));

  copy_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((u_load.copy_valid_r[0] & ~u_load.bank_valid_r) == '0 &&
                    (u_load.copy_valid_r[1] & ~u_load.bank_valid_r) == '0));

  end_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!u_load.end_r || (ends_owed_r == 2'd1 && !u_load.refuse_r)) &&
                    (state == STATE_IDLE || !u_load.end_r)));

  end_fetch_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (!u_load.end_r || (u_load.fetch_failed_r != readback_seen_r)));

  end_result_match_p :
  assert property (@(posedge i_clk) !i_rst_n || !u_load.end_r ||
                   (u_load.mismatch_r == (readback_seen_r ? mismatch_seen_r : '0) &&
                    u_load.ecc_err_r == (readback_seen_r ? ecc_seen_r : '0)));

  held_match_p :
  assert property (@(posedge i_clk) !i_rst_n || u_load.end_r || u_load.refuse_r ||
                   (u_load.mismatch_r | u_load.ecc_err_r) == failed_held_r);

  readback_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((state == STATE_IDLE || !readback_seen_r) &&
                    (!u_load.refuse_r || !readback_seen_r)));

  drain_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((state == STATE_IDLE || (shadow_r ?
                     (state == STATE_WAIT_BANK || bank_quiet_r) && !closed_r &&
                     (state == STATE_WAIT_BANK || state == STATE_FETCH ||
                      state == STATE_READBACK) :
                     (state == STATE_WAIT_CLOSED || closed_r) && state != STATE_WAIT_BANK)) &&
                    (!(state == STATE_FETCH || state == STATE_READBACK) ||
                     ((shadow_r || drained_r) && !bank_valid[target_r])) &&
                    (state != STATE_WAIT_BANK || !bank_valid[target_r]) &&
                    (!load_clear || state == STATE_FETCH)));

  // Reachability of the checked events
  write_c :
  cover property (@(posedge i_clk) i_rst_n && load_we);

  ended_c :
  cover property (@(posedge i_clk) i_rst_n && error && busy_r && !busy);

  background_write_c :
  cover property (@(posedge i_clk) i_rst_n && load_we && shadow_r);

  stale_release_clear_c :
  cover property (@(posedge i_clk) i_rst_n && load_clear && stale_seen_r);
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

  // The target bank of a background load stays free of events once seen free
  quiet_kept_m :
  assume property (bank_quiet_r |-> !i_bank_busy[target_r]);

  // A bank is written only when no event can read it: after the drain behind a
  // closed ingest for a direct load, once free of events for a background load
  ownership_p :
  assert property (load_we || load_clear || readback_start |->
                   load_bank == target_r && !bank_valid[target_r] &&
                   (shadow_r ? bank_quiet_r && !load_request : drained_r && load_request))
  else $error("oph_formal_load: bank %0d written while events may read it", load_bank);

  // A direct load closes the ingest for its whole span, a background load never
  request_p :
  assert property (load_request == (busy && !(start_taken ? i_start_shadow : shadow_r)))
  else $error("oph_formal_load: load request %0b in a load of the other kind", load_request);

  // A start is never taken while a swap is armed
  armed_start_p :
  assert property (i_start && i_swap_armed |-> busy == u_load.busy_r)
  else $error("oph_formal_load: start taken while a swap is armed");

  // The target bank is claimed for the whole load, and nothing reaches it before
  // the scrubber has released it for this claim
  claim_p :
  assert property (load_claim == claim_expected)
  else $error("oph_formal_load: claim %b, expected %b", load_claim, claim_expected);

  release_p :
  assert property (load_we || load_clear || readback_start |->
                   released_r[target_r] && fresh_r[target_r])
  else $error("oph_formal_load: bank %0d written before its release", target_r);

  // BANK_VALID of a bank is never set while a load of that bank runs, and rises
  // only with the end of a load of that bank
  bank_valid_p :
  assert property ((!writing || !bank_valid[target_r]) &&
                   (reset_r || bank_raised == '0 ||
                    (done && bank_raised == (NUM_BANKS'(1) << target_r))))
  else $error("oph_formal_load: valid banks %b while loading bank %0d", bank_valid, target_r);

  // Exactly one end pulse per start
  one_end_p :
  assert property (done || error |-> !(done && error) && ends_owed_r == 2'd1)
  else $error("oph_formal_load: end pulse with %0d ends owed", ends_owed_r);

  load_end_p :
  assert property (i_rst_n && busy && !i_start |=> busy || done || error)
  else $error("oph_formal_load: load ended without a pulse");

  // The load bank is set at least two cycles before each command and holds through it
  bank_settled_p :
  assert property (load_we || load_clear || readback_start |->
                   load_bank == bank_past_r[0] && load_bank == bank_past_r[1])
  else $error("oph_formal_load: load bank %0d, %0d and %0d over the last three cycles",
              load_bank, bank_past_r[0], bank_past_r[1]);

  // Read requests hold until taken and stay within the outstanding limit
  ar_held_p :
  assert property (i_rst_n && (dram_arvalid && !i_dram_arready) |=> dram_arvalid && $stable(
    dram_araddr
  ))
  else $error("oph_formal_load: ARVALID or ARADDR moved before ARREADY");

  outstanding_p :
  assert property (32'(open_r) <= AXI_MAX_OUTSTANDING)
  else $error("oph_formal_load: %0d bursts outstanding", open_r);

  // A copy is valid only in a valid bank, never while its bank is under load,
  // and rises only at the end of a load of its bank whose readback of it was clean
  copy_bank_p :
  assert property ((copy_valid[0] & ~bank_valid) == '0 && (copy_valid[1] & ~bank_valid) == '0)
  else $error("oph_formal_load: copies %b %b outside the valid banks %b", copy_valid[0],
              copy_valid[1], bank_valid);

  copy_load_p :
  assert property (writing |-> !copy_valid[0][target_r] && !copy_valid[1][target_r])
  else $error("oph_formal_load: copy of bank %0d valid under load", target_r);

  copy_raised_p :
  assert property (!reset_r |-> (copy_raised[0] & ~copy_allowed[0]) == '0 &&
                   (copy_raised[1] & ~copy_allowed[1]) == '0)
  else $error("oph_formal_load: copies %b %b raised, allowed %b %b", copy_raised[0],
              copy_raised[1], copy_allowed[0], copy_allowed[1]);

  // A load that succeeds raises the copy of every engine that read back clean
  copy_done_p :
  assert property (done |-> copy_valid[0][target_r] == !failed_seen[0] &&
                   copy_valid[1][target_r] == !failed_seen[1])
  else $error("oph_formal_load: copies %b %b after a load with readback failures %b",
              copy_valid[0], copy_valid[1], failed_seen);

  // The engines in service in the end cycle decide a load that reached its readback
  service_p :
  assert property ((done || error) && readback_seen_r |->
                   done == !service_failed && error_code == service_code)
  else $error("oph_formal_load: end %s code %0d with failures %b and FENCED %b",
              done ? "done" : "error", error_code, failed_seen, i_fenced);

  // RB_FAIL names the engines whose readback failed in the last load, and holds between ends
  readback_failed_p :
  assert property (readback_failed == ((done || error) ? failed_seen : failed_held_r))
  else $error("oph_formal_load: RB_FAIL %b, readback failures %b, held %b", readback_failed,
              failed_seen, failed_held_r);
`endif

endmodule
