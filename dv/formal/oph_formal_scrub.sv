// Scrubber proof wrapper

module oph_formal_scrub
  import oph_pkg::*;
#(
    parameter int NUM_LANES = NUM_LANES_REDUCED,
    parameter int ENGINE_ID = 0,
    parameter int POSITIONS = SCRUB_POSITIONS,
    parameter int NODE_POSITIONS = NODE_WORDS_TOTAL,
    parameter int RESULT_LATENCY = SCRUB_RESULT_LATENCY,
    parameter int BUSY_LATENCY = SCRUB_BUSY_LATENCY,
    // Largest interval the proof lets the registers set
    parameter int INTERVAL_MAX = 2
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                                                       i_enable,
    input  logic            [SCRUB_INTERVAL_W-1:0]                     i_interval,
    input  logic            [       NUM_BANKS-1:0]                     i_bank_valid,
    input  logic            [       NUM_BANKS-1:0]                     i_load_claim,
    output logic            [       NUM_BANKS-1:0]                     o_released,
    input  memory_mask_t    [       NUM_BANKS-1:0]                     i_walk_busy,
    output scrub_command_t  [       NUM_BANKS-1:0]                     o_command,
    output inject_command_t                                            o_inject,
    input  scrub_finding_t  [       NUM_BANKS-1:0]                     i_finding,
    input  logic            [       NUM_BANKS-1:0]                     i_writeback_busy,
    input  logic                                                       i_inject_start,
    input  inject_request_t                                            i_inject_request,
    input  logic                                                       i_inject_cancel,
    output logic                                                       o_inject_done,
    output logic                                                       o_inject_refused,
    output logic                                                       o_inject_aborted,
    output logic                                                       o_report_valid,
    output scrub_report_t                                              o_report,
    output logic            [       NUM_BANKS-1:0]                     o_count_ce,
    output logic            [       NUM_BANKS-1:0]                     o_count_ue,
    output model_addr_t     [       NUM_BANKS-1:0]                     o_position,
    output logic            [       NUM_BANKS-1:0][SCRUB_SWEEPS_W-1:0] o_sweeps
);

  localparam int DRAIN = (RESULT_LATENCY > BUSY_LATENCY) ? RESULT_LATENCY : BUSY_LATENCY;
  localparam int GAP_W = $clog2(SCRUB_LANE_LATENCY + 1);
  // A claim that lasts this long has been released
  localparam int RELEASE_BOUND = DRAIN + BUSY_LATENCY;
  localparam int SINCE_MAX = RELEASE_BOUND + 1;
  localparam int SINCE_W = $clog2(SINCE_MAX + 1);
  // The design's count of cycles since a bank's last command stops here
  localparam int QUIET_MAX = (DRAIN > SCRUB_LANE_LATENCY) ? DRAIN : SCRUB_LANE_LATENCY;
  localparam int AGE_W = $clog2(RELEASE_BOUND + 1);
  localparam int STALL_W = SCRUB_INTERVAL_W + 1;

  typedef logic [SINCE_W-1:0] since_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [GAP_W-1:0] gap_t;
  typedef logic [STALL_W-1:0] stall_t;
  typedef logic [SCRUB_INTERVAL_W-1:0] interval_t;

  oph_scrub #(
      .NUM_LANES     (NUM_LANES),
      .ENGINE_ID     (ENGINE_ID),
      .POSITIONS     (POSITIONS),
      .NODE_POSITIONS(NODE_POSITIONS),
      .RESULT_LATENCY(RESULT_LATENCY),
      .BUSY_LATENCY  (BUSY_LATENCY)
  ) u_scrub (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (i_enable),
      .i_interval      (i_interval),
      .i_bank_valid    (i_bank_valid),
      .i_load_claim    (i_load_claim),
      .o_released      (o_released),
      .i_walk_busy     (i_walk_busy),
      .o_command       (o_command),
      .o_inject        (o_inject),
      .i_finding       (i_finding),
      .i_writeback_busy(i_writeback_busy),
      .i_inject_start  (i_inject_start),
      .i_inject_request(i_inject_request),
      .i_inject_cancel (i_inject_cancel),
      .o_inject_done   (o_inject_done),
      .o_inject_refused(o_inject_refused),
      .o_inject_aborted(o_inject_aborted),
      .o_report_valid  (o_report_valid),
      .o_report        (o_report),
      .o_count_ce      (o_count_ce),
      .o_count_ue      (o_count_ue),
      .o_position      (o_position),
      .o_sweeps        (o_sweeps)
  );

  // Commands of each bank on the way to the lanes
  logic   [NUM_BANKS-1:0] sweep_read;
  logic   [NUM_BANKS-1:0] bank_command;
  logic   [NUM_BANKS-1:0] walk_clear;
  since_t [NUM_BANKS-1:0] since_r;
  logic   [NUM_BANKS-1:0] flush_seen_r;
  age_t   [NUM_BANKS-1:0] claim_age_r;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      sweep_read[bank] = o_command[bank].node_read || o_command[bank].leaf_read;
      bank_command[bank] = sweep_read[bank] || o_command[bank].flush ||
          ((o_inject.read || o_inject.write) && o_inject.bank == bank_t'(bank));
      walk_clear[bank] = (!o_command[bank].node_read ||
                          !i_walk_busy[bank][o_command[bank].node_level]) &&
          (!o_command[bank].leaf_read || !i_walk_busy[bank][MEMORY_LEAF]);
    end
  end

  // Count cycles since each bank's last command, and the length of each claim
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_r <= {NUM_BANKS{since_t'(SINCE_MAX)}};
      flush_seen_r <= '0;
      claim_age_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_command[bank]) begin
          since_r[bank] <= since_t'(1);
        end else if (since_r[bank] < since_t'(SINCE_MAX)) begin
          since_r[bank] <= since_r[bank] + 1'b1;
        end
        flush_seen_r[bank] <= i_load_claim[bank] && (flush_seen_r[bank] || o_command[bank].flush);
        if (!i_load_claim[bank]) begin
          claim_age_r[bank] <= '0;
        end else if (claim_age_r[bank] < age_t'(RELEASE_BOUND)) begin
          claim_age_r[bank] <= claim_age_r[bank] + 1'b1;
        end
      end
    end
  end

  // Track the injection as the registers see it
  logic request_ok;
  logic inject_accept;
  logic live_r;
  inject_request_t request_r;
  logic read_seen_r;
  gap_t since_read_r;
  logic done_expected_r;
  logic refused_expected_r;
  logic aborted_expected_r;
  logic abort_now;
  logic inject_match;

  assign request_ok = i_bank_valid[i_inject_request.bank] &&
      !i_load_claim[i_inject_request.bank] && 32'(i_inject_request.lane) < NUM_LANES &&
      (i_inject_request.memory == memory_t'(MEMORY_LEAF) ||
       32'(i_inject_request.address) < (NUM_SLOTS << i_inject_request.memory));
  assign inject_accept = i_inject_start && !live_r && request_ok;
  assign abort_now = live_r && !o_inject.write &&
      (i_inject_cancel || i_load_claim[request_r.bank] || !i_bank_valid[request_r.bank]);
  assign inject_match = o_inject.lane == request_r.lane && o_inject.bank == request_r.bank &&
      o_inject.memory == request_r.memory && o_inject.address == request_r.address &&
      o_inject.flip == request_r.flip;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      read_seen_r <= 1'b0;
      since_read_r <= '0;
      done_expected_r <= 1'b0;
      refused_expected_r <= 1'b0;
      aborted_expected_r <= 1'b0;
    end else begin
      if (inject_accept) begin
        live_r <= 1'b1;
      end else if (o_inject.write || abort_now) begin
        live_r <= 1'b0;
      end
      if (inject_accept || o_inject.write || abort_now) begin
        read_seen_r <= 1'b0;
      end else if (o_inject.read) begin
        read_seen_r <= 1'b1;
      end
      if (o_inject.read) begin
        since_read_r <= gap_t'(1);
      end else if (since_read_r < gap_t'(SCRUB_LANE_LATENCY)) begin
        since_read_r <= since_read_r + 1'b1;
      end
      done_expected_r <= o_inject.write;
      refused_expected_r <= i_inject_start && !live_r && !request_ok;
      aborted_expected_r <= abort_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inject_accept) begin
      request_r <= i_inject_request;
    end
  end

  // Count held cycles without a step of the position
  // A bank is held when it is enabled, valid, unclaimed, free of write-back and injection, and
  // the walk uses none of its RAMs. The design loads i_interval at each step and waits that
  // many cycles, so no run of held cycles without a step is longer than the interval loaded.
  logic [NUM_BANKS-1:0] held;
  logic [NUM_BANKS-1:0] held_r;
  model_addr_t [NUM_BANKS-1:0] position_r;
  logic [NUM_BANKS-1:0] stepped;
  interval_t interval_r;
  interval_t [NUM_BANKS-1:0] loaded_r;
  interval_t [NUM_BANKS-1:0] loaded;
  stall_t [NUM_BANKS-1:0] stall_r;
  stall_t [NUM_BANKS-1:0] stall;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      held[bank] = i_enable && i_bank_valid[bank] && !i_load_claim[bank] &&
          !i_writeback_busy[bank] && !(live_r && request_r.bank == bank_t'(bank)) &&
          i_walk_busy[bank] == '0;
      stepped[bank] = o_position[bank] != position_r[bank];
      loaded[bank] = stepped[bank] ? interval_r : loaded_r[bank];
      if (stepped[bank] || !held_r[bank]) begin
        stall[bank] = '0;
      end else if (stall_r[bank] != '1) begin
        stall[bank] = stall_r[bank] + 1'b1;
      end else begin
        stall[bank] = stall_r[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      position_r <= '0;
      interval_r <= '0;
      loaded_r <= '0;
      stall_r <= '0;
    end else begin
      held_r <= held;
      position_r <= o_position;
      interval_r <= i_interval;
      loaded_r <= loaded;
      stall_r <= stall;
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

  // Registers: a small interval keeps the proof short
  interval_m :
  assume property (@(posedge i_clk) 32'(i_interval) <= INTERVAL_MAX);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    // No sweep read of a claimed or invalid bank
    read_bank_p :
    assert property (@(posedge i_clk) !i_rst_n || !sweep_read[bank] ||
                     (i_bank_valid[bank] && !i_load_claim[bank]));

    // No sweep read of a RAM that the walk uses
    read_walk_p :
    assert property (@(posedge i_clk) !i_rst_n || walk_clear[bank]);

    // No sweep read of the bank of a pending injection
    read_inject_p :
    assert property (@(posedge i_clk) !i_rst_n || !sweep_read[bank] ||
                     !(live_r && request_r.bank == bank_t'(bank)));

    // One flush per claim, once the bank's reads have come back
    flush_p :
    assert property (@(posedge i_clk) !i_rst_n || !o_command[bank].flush ||
                     (i_load_claim[bank] && !flush_seen_r[bank] &&
                      32'(since_r[bank]) >= DRAIN && !sweep_read[bank]));

    // Released only while claimed, and only once the flush has reached the lanes
    released_p :
    assert property (@(posedge i_clk) !i_rst_n || !o_released[bank] ||
                     (i_load_claim[bank] && flush_seen_r[bank] &&
                      32'(since_r[bank]) >= BUSY_LATENCY));

    // A claim that has lasted the bound is released
    release_bound_p :
    assert property (@(posedge i_clk) !i_rst_n || !i_load_claim[bank] ||
                     32'(claim_age_r[bank]) < RELEASE_BOUND || o_released[bank]);

    // A held bank steps within the interval loaded at its last step, plus one cycle
    progress_p :
    assert property (@(posedge i_clk) !i_rst_n || stall[bank] <= stall_t'(loaded[bank]));

    // Strengthen the induction
    since_s :
    assert property (@(posedge i_clk) !i_rst_n ||
                     32'(u_scrub.quiet_r[bank]) ==
                     ((32'(since_r[bank]) < QUIET_MAX) ? 32'(since_r[bank]) : QUIET_MAX));

    flush_seen_s :
    assert property (@(posedge i_clk) !i_rst_n || flush_seen_r[bank] == u_scrub.flush_sent_r[bank]);

    released_s :
    assert property (@(posedge i_clk) !i_rst_n || !u_scrub.released_r[bank] ||
                     (u_scrub.flush_sent_r[bank] && 32'(since_r[bank]) > BUSY_LATENCY));

    // Within a claim the flush comes at most DRAIN cycles in, and the release follows it
    claim_s :
    assert property (@(posedge i_clk) !i_rst_n ||
                     ((claim_age_r[bank] == '0) ?
                          (!u_scrub.flush_sent_r[bank] && !u_scrub.released_r[bank]) :
                          (u_scrub.flush_sent_r[bank] ?
                               (32'(since_r[bank]) <= 32'(claim_age_r[bank]) + 1 &&
                                32'(claim_age_r[bank]) < 32'(since_r[bank]) + DRAIN &&
                                u_scrub.released_r[bank] ==
                                (32'(since_r[bank]) > BUSY_LATENCY)) :
                               (32'(since_r[bank]) <= DRAIN &&
                                32'(since_r[bank]) > 32'(claim_age_r[bank]) &&
                                !u_scrub.released_r[bank]))));

    stall_s :
    assert property (@(posedge i_clk) !i_rst_n ||
                     32'(stall[bank]) + 32'(u_scrub.wait_r[bank]) <= 32'(loaded[bank]));
  end

  // Injection commands go to the request taken, to a free RAM of a valid, unclaimed bank
  inject_target_p :
  assert property (@(posedge i_clk) !i_rst_n || !(o_inject.read || o_inject.write) ||
                   (live_r && inject_match && i_bank_valid[o_inject.bank] &&
                    !i_load_claim[o_inject.bank] &&
                    !i_walk_busy[o_inject.bank][o_inject.memory]));

  // No write after a cancel or an abort, and none before its read has had its lane latency
  inject_write_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_inject.write ||
                   (!i_inject_cancel && read_seen_r &&
                    32'(since_read_r) >= SCRUB_LANE_LATENCY && !o_inject.read));

  // The read follows the bank's sweep reads and write-backs
  inject_read_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_inject.read ||
                   (!read_seen_r && !i_writeback_busy[o_inject.bank] &&
                    32'(since_r[o_inject.bank]) >= DRAIN));

  // Status pulses one cycle after the write, the refusal and the abort
  inject_status_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (o_inject_done == done_expected_r && o_inject_refused == refused_expected_r &&
                    o_inject_aborted == aborted_expected_r));

  // Strengthen the induction
  inject_state_s :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (live_r == (u_scrub.inject_state_r != 2'd0) &&
                    read_seen_r == (u_scrub.inject_state_r == 2'd2) &&
                    u_scrub.inject_state_r != 2'd3 &&
                    (!live_r || u_scrub.inject_r == request_r)));

  inject_gap_s :
  assert property (@(posedge i_clk) !i_rst_n || !read_seen_r ||
                   (32'(since_read_r) == ((32'(since_r[request_r.bank]) < SCRUB_LANE_LATENCY) ?
                                          32'(since_r[request_r.bank]) : SCRUB_LANE_LATENCY)));

  // Reachability of the checked events
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_cover
    released_c :
    cover property (@(posedge i_clk) i_rst_n && o_released[bank]);

    wrap_c :
    cover property (@(posedge i_clk) i_rst_n && o_sweeps[bank] != '0);
  end

  done_c :
  cover property (@(posedge i_clk) i_rst_n && o_inject_done);

  aborted_after_read_c :
  cover property (@(posedge i_clk) i_rst_n && abort_now && read_seen_r);

  stalled_c :
  cover property (@(posedge i_clk) i_rst_n && stall[0] == stall_t'(INTERVAL_MAX));
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
    read_bank_p :
    assert property (sweep_read[bank] |-> i_bank_valid[bank] && !i_load_claim[bank])
    else $error("oph_formal_scrub: sweep read of claimed or invalid bank %0d", bank);

    read_walk_p :
    assert property (walk_clear[bank])
    else $error("oph_formal_scrub: sweep read of a bank %0d RAM that the walk uses", bank);

    read_inject_p :
    assert property (sweep_read[bank] |-> !(live_r && request_r.bank == bank_t'(bank)))
    else $error("oph_formal_scrub: sweep read of bank %0d with an injection pending", bank);

    flush_p :
    assert property (o_command[bank].flush |->
                     i_load_claim[bank] && !flush_seen_r[bank] &&
                     32'(since_r[bank]) >= DRAIN && !sweep_read[bank])
    else $error("oph_formal_scrub: flush of bank %0d out of turn", bank);

    released_p :
    assert property (o_released[bank] |->
                     i_load_claim[bank] && flush_seen_r[bank] &&
                     32'(since_r[bank]) >= BUSY_LATENCY)
    else $error("oph_formal_scrub: bank %0d released early", bank);

    release_bound_p :
    assert property (i_load_claim[bank] && 32'(claim_age_r[bank]) >= RELEASE_BOUND |->
                     o_released[bank])
    else $error("oph_formal_scrub: bank %0d claimed %0d cycles, not released", bank, RELEASE_BOUND);

    progress_p :
    assert property (stall[bank] <= stall_t'(loaded[bank]))
    else
      $error(
          "oph_formal_scrub: bank %0d held %0d cycles without a step, interval %0d",
          bank,
          stall[bank],
          loaded[bank]
      );
  end

  inject_target_p :
  assert property ((o_inject.read || o_inject.write) |->
                   live_r && inject_match && i_bank_valid[o_inject.bank] &&
                   !i_load_claim[o_inject.bank] && !i_walk_busy[o_inject.bank][o_inject.memory])
  else $error("oph_formal_scrub: injection command off its request or onto a busy RAM");

  inject_write_p :
  assert property (o_inject.write |->
                   !i_inject_cancel && read_seen_r && 32'(since_read_r) >= SCRUB_LANE_LATENCY &&
                   !o_inject.read)
  else $error("oph_formal_scrub: injection write after an abort or too soon after its read");

  inject_read_p :
  assert property (o_inject.read |->
                   !read_seen_r && !i_writeback_busy[o_inject.bank] &&
                   32'(since_r[o_inject.bank]) >= DRAIN)
  else $error("oph_formal_scrub: injection read with the bank's reads or write-backs pending");

  inject_status_p :
  assert property (o_inject_done == done_expected_r && o_inject_refused == refused_expected_r &&
                   o_inject_aborted == aborted_expected_r)
  else
    $error(
        "oph_formal_scrub: injection status %b%b%b, expected %b%b%b",
        o_inject_done,
        o_inject_refused,
        o_inject_aborted,
        done_expected_r,
        refused_expected_r,
        aborted_expected_r
    );
`endif

endmodule
