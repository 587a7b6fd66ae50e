// Bank ownership proof wrapper

module oph_formal_banks
  import oph_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_REDUCED
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_feat_tvalid,
  input  logic [AXIS_DATA_W-1:0] i_feat_tdata,
  input  logic [FEAT_USER_W-1:0] i_feat_tuser,
  input  logic                   i_feat_tlast,
  input  logic                   i_hold,
  input  logic                   i_swap_seq_write,
  input  seq_t                   i_swap_seq_data,
  input  logic                   i_swap_arm,
  input  logic                   i_swap_cancel,
  input  engine_banks_t          i_engine_bank_ue,
  input  logic                   i_fence_write,
  input  engine_mask_t           i_fence_value,
  input  logic                   i_fence_auto,
  input  engine_mask_t           i_walk_ue_valid,
  input  logic [NUM_ENGINES-1:0] i_walk_ue_bank,
  input  engine_banks_t          i_scrub_ue,
  input  logic                   i_start,
  input  logic                   i_start_shadow,
  input  logic [ AXI_ADDR_W-1:0] i_start_addr,
  input  logic                   i_dram_arready,
  input  logic                   i_dram_rvalid,
  input  logic [ AXI_DATA_W-1:0] i_dram_rdata,
  input  logic [            1:0] i_dram_rresp,
  input  logic                   i_dram_rlast,
  input  logic [NUM_ENGINES-1:0] i_readback_done,
  input  logic [NUM_ENGINES-1:0] i_readback_mismatch,
  input  logic [NUM_ENGINES-1:0] i_readback_ecc_err,
  input  logic [  NUM_BANKS-1:0] i_release_go,
  output logic                   o_feat_tready,
  output seq_t                   o_next_seq,
  output logic                   o_burst_open,
  output logic                   o_burst_last,
  output logic                   o_dram_rready,
  output logic                   o_readback_open
);

  // Cycles from an event's start to its trigger, the span of the replaced pipeline
  localparam int FLIGHT = LATENCY - INGEST_STAGES;
  localparam int TOTAL_W = $clog2(FLIGHT + 1);
  localparam int OUTSTANDING_W = $clog2(AXI_MAX_OUTSTANDING + 1) + 1;
  localparam int BURST_BEAT_W = $clog2(AXI_BURST_BEATS);

  // Loader states in declaration order
  // The proof front end does not reach enumeration constants inside an
  // instance, so the state register is compared with its encoding.
  localparam int STATE_W = 3;
  localparam logic [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam logic [STATE_W-1:0] STATE_WAIT_CLOSED = 3'd1;
  localparam logic [STATE_W-1:0] STATE_DRAIN = 3'd2;
  localparam logic [STATE_W-1:0] STATE_FETCH = 3'd3;
  localparam logic [STATE_W-1:0] STATE_READBACK = 3'd4;
  localparam logic [STATE_W-1:0] STATE_WAIT_BANK = 3'd5;

  // Ingest
  logic closed;
  logic [NUM_ENGINES-1:0] stage_we;
  logic [BEAT_W-1:0] stage_beat;
  logic [AXIS_DATA_W-1:0] stage_data;
  logic [FEATURES_PER_BEAT-1:0] stage_invalid;
  logic [START_COPIES-1:0][NUM_ENGINES-1:0] start_copies;
  logic [NUM_ENGINES-1:0] start;
  region_t start_region;
  seq_t start_seq;
  bank_t start_bank;
  logic meta_valid;
  event_meta_t meta;
  bank_t active_bank;
  logic swap_armed;
  logic swap_may_come;
  seq_t swap_seq;
  logic swap_done;
  seq_t swap_done_seq;
  logic swap_refused;
  logic count_accepted;
  logic count_overrun;
  logic count_rejected;
  logic count_framing;
  engine_mask_t fenced;
  logic fence_refused;
  logic fence_auto_done;
  logic fence_auto_engine;

  // Loader
  logic load_request;
  logic pipe_idle;
  logic [NUM_BANKS-1:0] bank_valid;
  bank_t load_bank;
  logic load_busy;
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

  // Events in flight
  logic [NUM_BANKS-1:0] bank_busy;
  engine_mask_t engine_busy;
  logic retire;
  bank_t retire_bank;
  logic retire_engine;

  // The second channel stays off, so its match outputs are not checked here
  /* verilator lint_off UNUSEDSIGNAL */
  logic pair_start;
  logic pair_engine;
  coord_t pair_coord;
  /* verilator lint_on UNUSEDSIGNAL */

  oph_ingest u_ingest (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_feat_tvalid   (i_feat_tvalid),
    .o_feat_tready   (o_feat_tready),
    .i_feat_tdata    (i_feat_tdata),
    .i_feat_tuser    (i_feat_tuser),
    .i_feat_tlast    (i_feat_tlast),
    .i_bank_valid    (bank_valid),
    .i_copy_valid    (copy_valid),
    .i_engine_bank_ue(i_engine_bank_ue),
    .i_fence_write   (i_fence_write),
    .i_fence_value   (i_fence_value),
    .i_fence_auto    (i_fence_auto),
    .i_walk_ue_valid (i_walk_ue_valid),
    .i_walk_ue_bank  (i_walk_ue_bank),
    .i_scrub_ue      (i_scrub_ue),
    .i_hold          (i_hold),
    .i_load_request  (load_request),
    .i_load_busy     (load_busy),
    .i_swap_seq_write(i_swap_seq_write),
    .i_swap_seq_data (i_swap_seq_data),
    .i_swap_arm      (i_swap_arm),
    .i_swap_cancel   (i_swap_cancel),
    .i_ch2_enable    (1'b0),
    .i_ch2_beat      ('0),
    .i_pair_matched  (1'b0),
    .o_pair_start    (pair_start),
    .o_pair_engine   (pair_engine),
    .o_pair_coord    (pair_coord),
    .o_closed        (closed),
    .o_stage_we      (stage_we),
    .o_stage_beat    (stage_beat),
    .o_stage_data    (stage_data),
    .o_stage_invalid (stage_invalid),
    .o_start         (start_copies),
    .o_start_region  (start_region),
    .o_start_seq     (start_seq),
    .o_start_bank    (start_bank),
    .o_meta_valid    (meta_valid),
    .o_meta          (meta),
    .o_active_bank   (active_bank),
    .o_swap_armed    (swap_armed),
    .o_swap_may_come (swap_may_come),
    .o_swap_seq      (swap_seq),
    .o_next_seq      (o_next_seq),
    .o_swap_done     (swap_done),
    .o_swap_done_seq (swap_done_seq),
    .o_swap_refused  (swap_refused),
    .o_count_accepted(count_accepted),
    .o_count_overrun (count_overrun),
    .o_count_rejected(count_rejected),
    .o_count_framing (count_framing),
    .o_fenced        (fenced),
    .o_fence_refused (fence_refused),
    .o_fence_auto_done(fence_auto_done),
    .o_fence_auto_engine(fence_auto_engine)
  );

  oph_inflight u_inflight (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_accept     (meta_valid),
    .i_accept_bank(meta.bank),
    .i_retire     (retire),
    .i_retire_bank(retire_bank),
    .o_bank_busy  (bank_busy),
    .i_accept_engine(meta.engine),
    .i_result_valid(retire),
    .i_result_engine(retire_engine),
    .o_engine_busy(engine_busy)
  );

  oph_load #(
    .NUM_LANES(NUM_LANES)
  ) u_load (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_start              (i_start),
    .i_start_shadow       (i_start_shadow),
    .i_start_addr         (i_start_addr),
    .o_load_request       (load_request),
    .i_ingest_closed      (closed),
    .i_pipe_idle          (pipe_idle),
    .i_active_bank        (active_bank),
    .i_swap_armed         (swap_armed),
    .i_bank_busy          (bank_busy),
    .o_bank_valid         (bank_valid),
    .o_load_bank          (load_bank),
    .o_busy               (load_busy),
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
    .i_fenced             (fenced),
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

  // Carry every started event and its bank to its trigger
  // The engines, merge and decide keep an event's bank and take exactly
  // L - 1 cycles from start to trigger, so a delay line stands in for them.
  logic start_any;
  logic [FLIGHT-1:0] flight_r;
  logic [FLIGHT-1:0] flight_bank_r;
  logic [FLIGHT-1:0] flight_engine_r;

  assign start = start_copies[0];
  assign start_any = |start;

  // Every copy of the start is the same start
  always_comb begin
    for (int copy = 1; copy < START_COPIES; copy++) begin
      assert (!i_rst_n || start_copies[copy] == start);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else begin
      flight_r <= {flight_r[FLIGHT-2:0], start_any};
    end
  end

  always_ff @(posedge i_clk) begin
    flight_bank_r <= {flight_bank_r[FLIGHT-2:0], start_bank};
    flight_engine_r <= {flight_engine_r[FLIGHT-2:0], start[1]};
  end

  assign retire = flight_r[FLIGHT-1];
  assign retire_bank = flight_bank_r[FLIGHT-1];
  assign retire_engine = flight_engine_r[FLIGHT-1];
  assign pipe_idle = (flight_r == '0);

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

  // Engines read the target bank back from the readback start to their done pulse
  logic readback_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      readback_open_r <= 1'b0;
    end else if (readback_start) begin
      readback_open_r <= 1'b1;
    end else if (i_readback_done != '0) begin
      readback_open_r <= 1'b0;
    end
  end

  assign o_readback_open = readback_open_r;

  // The loader clears, writes or reads back its bank
  logic owning;

  assign owning = load_clear || load_we || readback_start || readback_open_r;

  // Count the events of one bank between start and trigger
  function automatic logic [TOTAL_W-1:0] in_flight(
    input logic [FLIGHT-1:0] flight, input logic [FLIGHT-1:0] flight_bank, input bank_t bank);
    logic [TOTAL_W-1:0] total;
    total = '0;
    for (int stage = 0; stage < FLIGHT; stage++) begin
      total = total + TOTAL_W'(flight[stage] && flight_bank[stage] == bank);
    end
    return total;
  endfunction

  // Check that no two flights are closer than an event slot
  function automatic logic flights_spaced(input logic [FLIGHT-1:0] flight);
    logic spaced;
    spaced = 1'b1;
    for (int stage = 0; stage < FLIGHT; stage++) begin
      for (int gap = 1; gap < EVENT_SLOT_CYCLES; gap++) begin
        if (stage + gap < FLIGHT && flight[stage] && flight[stage+gap]) begin
          spaced = 1'b0;
        end
      end
    end
    return spaced;
  endfunction

  // Events of each bank in flight, the one started now included
  logic [NUM_BANKS-1:0][TOTAL_W-1:0] flying;
  logic [NUM_BANKS-1:0] busy_expected;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      flying[bank] = in_flight(flight_r, flight_bank_r, bank_t'(bank));
      busy_expected[bank] = (start_any && start_bank == bank_t'(bank)) || flying[bank] != '0;
    end
  end

  // Loader state as its encoding
  logic [STATE_W-1:0] state;
  logic shadow;
  logic loading;

  assign state   = STATE_W'(u_load.state_r);
  assign shadow  = u_load.shadow_r;
  assign loading = (state == STATE_FETCH) || (state == STATE_READBACK);

  // A load waits for events to leave: a background load for those of its bank,
  // a direct load for all
  logic waiting;
  logic draining;

  assign waiting  = (state == STATE_WAIT_BANK) && bank_busy[load_bank];
  assign draining = (state == STATE_WAIT_CLOSED || state == STATE_DRAIN) && !pipe_idle;

  // The loader proof's environment: a drained pipeline and a bank seen free of
  // events, both as that proof tracks them
  logic start_taken;
  logic drained_r;
  logic bank_quiet_r;

  assign start_taken = i_start && load_busy && (!u_load.busy_r || done || error);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !load_request) begin
      drained_r <= 1'b0;
    end else if (closed && pipe_idle) begin
      drained_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !load_busy || start_taken) begin
      bank_quiet_r <= 1'b0;
    end else if (u_load.busy_r && shadow && !bank_busy[load_bank]) begin
      bank_quiet_r <= 1'b1;
    end
  end

  // Copies in the cycle of each deciding beat, which the start follows by a cycle
  engine_banks_t copy_valid_r;

  always_ff @(posedge i_clk) begin
    copy_valid_r <= copy_valid;
  end

  // Engines whose copy of a valid bank is not valid
  engine_banks_t copy_missing;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      copy_missing[engine] = bank_valid & ~copy_valid[engine];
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

  // The register block sends a SWAP_SEQ write apart from an arm or cancel
  request_one_m :
  assume property (@(posedge i_clk) !(i_swap_seq_write && (i_swap_arm || i_swap_cancel)));

  // FENCE_CTRL writes come from separate register writes
  fence_write_m :
  assume property (@(posedge i_clk) !i_rst_n || !$past(i_fence_write) || !i_fence_write);

  // DRAM returns 16-beat bursts only for requested reads
  read_open_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_dram_rvalid || o_burst_open);

  read_last_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_dram_rvalid || i_dram_rlast == o_burst_last);

  // Both engines finish their readback together, and only after it started
  readback_pair_m :
  assume property (@(posedge i_clk) (i_readback_done == '0) || (i_readback_done == '1));

  readback_open_m :
  assume property (@(posedge i_clk) !i_rst_n || i_readback_done == '0 || readback_open_r);

  // No event of the bank being loaded is in flight while the loader clears,
  // writes or reads it back
  owner_p :
  assert property (@(posedge i_clk) !i_rst_n || !owning || !bank_busy[load_bank]);

  owner_count_p :
  assert property (@(posedge i_clk) !i_rst_n || !owning || u_inflight.count_r[load_bank] == '0);

  owner_flight_p :
  assert property (@(posedge i_clk) !i_rst_n || !owning || !busy_expected[load_bank]);

  // The loader claims the bank and owns it only once the scrubber has released it
  owner_release_p :
  assert property (@(posedge i_clk) !i_rst_n || !owning ||
                   (load_claim == (NUM_BANKS'(1) << load_bank) && released_r[load_bank] &&
                    fresh_r[load_bank]));

  claim_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   load_claim == (u_load.busy_r ? NUM_BANKS'(1) << load_bank : '0));

  // A load keeps its kind and bank, and no swap is armed while it runs
  load_kind_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (32'(state) <= 32'(STATE_WAIT_BANK) &&
                    u_load.busy_r == (state != STATE_IDLE) &&
                    (shadow ? !(state == STATE_WAIT_CLOSED || state == STATE_DRAIN) :
                              state != STATE_WAIT_BANK) &&
                    (state == STATE_IDLE ||
                     (!swap_armed && (shadow ? (load_bank != active_bank && !load_request) :
                                               (load_bank == active_bank && load_request))))));

  // The pipeline stays idle once drained, and a bank stays free once seen free,
  // as the loader proof assumes
  idle_kept_p :
  assert property (@(posedge i_clk) !i_rst_n || !drained_r || pipe_idle);

  quiet_kept_p :
  assert property (@(posedge i_clk) !i_rst_n || !bank_quiet_r || !bank_busy[load_bank]);

  // Strengthen the induction
  release_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((fresh_r & ~released_r) == '0 &&
                    (!(u_load.busy_r && u_load.release_armed_r && released_r[load_bank]) ||
                     fresh_r[load_bank]) &&
                    (!loading || (released_r[load_bank] && fresh_r[load_bank] &&
                                  u_load.release_armed_r))));

  busy_match_p :
  assert property (@(posedge i_clk) !i_rst_n || bank_busy == busy_expected);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_count
    count_match_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     TOTAL_W'(u_inflight.count_r[bank]) == flying[bank]);
  end

  flight_spacing_p :
  assert property (@(posedge i_clk) !i_rst_n || flights_spaced(flight_r));

  // A copy is valid only in a valid bank and never while the loader owns its bank
  copy_bank_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((copy_valid[0] & ~bank_valid) == '0 && (copy_valid[1] & ~bank_valid) == '0));

  copy_owner_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   !((owning || loading) && (copy_valid[0][load_bank] || copy_valid[1][load_bank])));

  // An engine whose copy of a valid bank is not valid stays fenced
  copy_fenced_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((copy_missing[0] == '0 || fenced[0]) && (copy_missing[1] == '0 || fenced[1])));

  // An event starts only on an engine whose copy of its bank was valid at its deciding beat
  accept_copy_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!start[0] || copy_valid_r[0][start_bank]) &&
                    (!start[1] || copy_valid_r[1][start_bank])));

  meta_match_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (meta_valid == start_any && (!start_any || meta.bank == start_bank)));

  load_quiet_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (shadow ? (!(state == STATE_WAIT_BANK || loading) ||
                              !(start_any && start_bank == load_bank)) &&
                             (!loading || !busy_expected[load_bank]) :
                             (!(state == STATE_DRAIN || loading) || !start_any) &&
                             (!loading || flight_r == '0)));

  load_owner_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((!(load_clear || load_we) || loading) &&
                    (!(readback_start || readback_open_r) || state == STATE_READBACK)));

  load_state_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (u_load.fetch_r == (state == STATE_FETCH) &&
                    (state == STATE_FETCH ||
                     (u_load.outstanding_r == '0 && !dram_arvalid && beat_r == '0 &&
                      !u_load.beat_valid_r))));

  load_copy_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   ((u_load.copy_valid_r[0] & ~u_load.bank_valid_r) == '0 &&
                    (u_load.copy_valid_r[1] & ~u_load.bank_valid_r) == '0 &&
                    (!(state == STATE_WAIT_BANK || loading) || !u_load.bank_valid_r[load_bank]) &&
                    (state == STATE_IDLE || !u_load.end_r)));

  load_burst_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (32'(u_load.outstanding_r) == 32'(open_r) + 32'(dram_arvalid) +
                    32'(u_load.burst_done) &&
                    32'(u_load.outstanding_r) <= AXI_MAX_OUTSTANDING &&
                    u_load.burst_beat_r == beat_r - BURST_BEAT_W'(u_load.beat_valid_r) &&
                    (!u_load.beat_valid_r ||
                     u_load.beat_last_r ==
                     (u_load.burst_beat_r == BURST_BEAT_W'(AXI_BURST_BEATS - 1)))));

  // Reachability of the checked events
  write_c :
  cover property (@(posedge i_clk) i_rst_n && load_we && !shadow);

  background_write_c :
  cover property (@(posedge i_clk) i_rst_n && load_we && shadow);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The register block sends a SWAP_SEQ write apart from an arm or cancel
  request_one_m :
  assume property (!(i_swap_seq_write && (i_swap_arm || i_swap_cancel)));

  // DRAM returns 16-beat bursts only for requested reads
  read_open_m :
  assume property (i_dram_rvalid |-> o_burst_open && i_dram_rlast == o_burst_last);

  // Both engines finish their readback together, and only after it started
  readback_open_m :
  assume property (i_readback_done == '0 || (i_readback_done == '1 && readback_open_r));

  // No event of the bank being loaded is in flight while the loader clears,
  // writes or reads it back
  owner_p :
  assert property (owning |-> !bank_busy[load_bank])
  else $error("oph_formal_banks: bank %0d owned by the loader with events in flight", load_bank);

  owner_count_p :
  assert property (owning |-> u_inflight.count_r[load_bank] == '0)
  else
    $error(
      "oph_formal_banks: bank %0d owned by the loader with count %0d",
      load_bank,
      u_inflight.count_r[load_bank]
    );

  owner_flight_p :
  assert property (owning |-> !busy_expected[load_bank])
  else $error("oph_formal_banks: bank %0d owned by the loader with an event started", load_bank);

  // The loader claims the bank and owns it only once the scrubber has released it
  owner_release_p :
  assert property (owning |-> load_claim == (NUM_BANKS'(1) << load_bank) &&
                   released_r[load_bank] && fresh_r[load_bank])
  else $error("oph_formal_banks: bank %0d owned by the loader before its release", load_bank);

  claim_p :
  assert property (load_claim == (u_load.busy_r ? NUM_BANKS'(1) << load_bank : '0))
  else $error("oph_formal_banks: claim %b with loader busy %0b", load_claim, u_load.busy_r);

  // A load keeps its kind and bank, and no swap is armed while it runs
  load_kind_p :
  assert property (state != STATE_IDLE |-> !swap_armed &&
                   (shadow ? load_bank != active_bank && !load_request :
                             load_bank == active_bank && load_request))
  else
    $error(
      "oph_formal_banks: load of bank %0d with bank %0d active, armed %0b",
      load_bank,
      active_bank,
      swap_armed
    );

  // The pipeline stays idle once drained, and a bank stays free once seen free,
  // as the loader proof assumes
  idle_kept_p :
  assert property (drained_r |-> pipe_idle)
  else $error("oph_formal_banks: event started after the drain");

  quiet_kept_p :
  assert property (bank_quiet_r |-> !bank_busy[load_bank])
  else $error("oph_formal_banks: event of bank %0d started after it was seen free", load_bank);

  // Busy exactly while an event of the bank is in flight
  busy_match_p :
  assert property (bank_busy == busy_expected)
  else $error("oph_formal_banks: busy %b, events in flight %b", bank_busy, busy_expected);

  // A copy is valid only in a valid bank and never while the loader owns its bank
  copy_bank_p :
  assert property ((copy_valid[0] & ~bank_valid) == '0 && (copy_valid[1] & ~bank_valid) == '0)
  else $error("oph_formal_banks: copies %b %b outside the valid banks %b", copy_valid[0],
              copy_valid[1], bank_valid);

  copy_owner_p :
  assert property (owning || loading |-> !copy_valid[0][load_bank] && !copy_valid[1][load_bank])
  else $error("oph_formal_banks: copy of bank %0d valid while the loader owns it", load_bank);

  // An engine whose copy of a valid bank is not valid stays fenced
  copy_fenced_p :
  assert property ((copy_missing[0] == '0 || fenced[0]) && (copy_missing[1] == '0 || fenced[1]))
  else $error("oph_formal_banks: copies %b %b missing with FENCED %b", copy_missing[0],
              copy_missing[1], fenced);

  // An event starts only on an engine whose copy of its bank was valid at its deciding beat
  accept_copy_p :
  assert property ((!start[0] || copy_valid_r[0][start_bank]) &&
                   (!start[1] || copy_valid_r[1][start_bank]))
  else $error("oph_formal_banks: event of bank %0d started on engines %b with copies %b %b",
              start_bank, start, copy_valid_r[0], copy_valid_r[1]);
`endif

endmodule
