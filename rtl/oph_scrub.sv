// Background scrubber

module oph_scrub
  import oph_pkg::*;
#(
    parameter int NUM_LANES = NUM_LANES_FULL,
    parameter int ENGINE_ID = 0,
    // Positions of a sweep, and those of them with a node word
    parameter int POSITIONS = SCRUB_POSITIONS,
    parameter int NODE_POSITIONS = NODE_WORDS_TOTAL,
    parameter int RESULT_LATENCY = SCRUB_RESULT_LATENCY,
    parameter int BUSY_LATENCY = SCRUB_BUSY_LATENCY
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

  // A bank is quiet once its last command has produced its finding and its queue entry
  localparam int DRAIN_CYCLES = (RESULT_LATENCY > BUSY_LATENCY) ? RESULT_LATENCY : BUSY_LATENCY;
  localparam int QUIET_MAX =
      (DRAIN_CYCLES > SCRUB_LANE_LATENCY) ? DRAIN_CYCLES : SCRUB_LANE_LATENCY;
  localparam int QUIET_W = $clog2(QUIET_MAX + 1);
  localparam int HISTORY = RESULT_LATENCY;

  typedef logic [QUIET_W-1:0] quiet_t;
  typedef logic [NODE_ADDR_W-1:0] node_addr_t;
  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [SCRUB_INTERVAL_W-1:0] interval_t;
  typedef logic [SCRUB_SWEEPS_W-1:0] sweeps_t;

  localparam model_addr_t LAST_POSITION = model_addr_t'(POSITIONS - 1);
  localparam model_addr_t LAST_NODE_POSITION = model_addr_t'(NODE_POSITIONS - 1);
  localparam quiet_t QUIET_FULL = quiet_t'(QUIET_MAX);
  localparam quiet_t QUIET_DRAINED = quiet_t'(DRAIN_CYCLES);
  localparam quiet_t QUIET_FLUSHED = quiet_t'(BUSY_LATENCY);
  localparam quiet_t QUIET_INJECT_GAP = quiet_t'(SCRUB_LANE_LATENCY);
  localparam memory_t LEAF_MEMORY = memory_t'(MEMORY_LEAF);

  // The proof bench compares the injection state with these encodings
  typedef enum logic [1:0] {
    INJECT_IDLE  = 2'd0,
    INJECT_READ  = 2'd1,
    INJECT_WRITE = 2'd2
  } inject_state_e;

  // Last address of a node level
  function automatic node_addr_t level_last(input level_t level);
    return node_addr_t'((NUM_SLOTS << level) - 1);
  endfunction

  // Whether a target names a word that exists in a lane of this engine
  function automatic logic target_exists(input lane_index_t lane, input memory_t memory,
                                         input model_addr_t address);
    logic address_fits;
    address_fits = (memory == LEAF_MEMORY) || ((32'(address) >> (SLOT_W + 32'(memory))) == 0);
    return (32'(lane) < NUM_LANES) && address_fits;
  endfunction

  // Sweep position
  model_addr_t     [NUM_BANKS-1:0]              position_r;
  model_addr_t     [NUM_BANKS-1:0]              position_nxt;
  level_t          [NUM_BANKS-1:0]              level_r;
  level_t          [NUM_BANKS-1:0]              level_nxt;
  node_addr_t      [NUM_BANKS-1:0]              offset_r;
  node_addr_t      [NUM_BANKS-1:0]              offset_nxt;
  logic            [NUM_BANKS-1:0]              node_active_r;
  logic            [NUM_BANKS-1:0]              node_active_nxt;
  logic            [NUM_BANKS-1:0]              leaf_done_r;
  logic            [NUM_BANKS-1:0]              leaf_done_nxt;
  logic            [NUM_BANKS-1:0]              node_done_r;
  logic            [NUM_BANKS-1:0]              node_done_nxt;
  interval_t       [NUM_BANKS-1:0]              wait_r;
  interval_t       [NUM_BANKS-1:0]              wait_nxt;
  sweeps_t         [NUM_BANKS-1:0]              sweeps_r;
  sweeps_t         [NUM_BANKS-1:0]              sweeps_nxt;

  // Sweep issue
  logic            [NUM_BANKS-1:0]              inject_hold;
  logic            [NUM_BANKS-1:0]              sweep_allowed;
  logic            [NUM_BANKS-1:0]              leaf_issue;
  logic            [NUM_BANKS-1:0]              node_issue;
  logic            [NUM_BANKS-1:0]              position_done;

  // Hand-over to a load
  quiet_t          [NUM_BANKS-1:0]              quiet_r;
  quiet_t          [NUM_BANKS-1:0]              quiet_nxt;
  logic            [NUM_BANKS-1:0]              bank_command;
  logic            [NUM_BANKS-1:0]              flush;
  logic            [NUM_BANKS-1:0]              flush_sent_r;
  logic            [NUM_BANKS-1:0]              released_r;
  logic            [NUM_BANKS-1:0]              released_nxt;

  // Injection
  inject_state_e                                inject_state_r;
  inject_state_e                                inject_state_nxt;
  inject_request_t                              inject_r;
  bank_t                                        inject_bank;
  logic                                         target_ok;
  logic                                         request_ok;
  logic                                         inject_accept;
  logic                                         inject_refuse;
  logic                                         inject_free;
  logic                                         inject_read;
  logic                                         inject_write;
  logic                                         inject_abort;
  logic                                         inject_done_r;
  logic                                         inject_refused_r;
  logic                                         inject_aborted_r;

  // Issue history, one stage per cycle of the result latency
  logic            [NUM_BANKS-1:0][HISTORY-1:0] history_live_r;
  logic            [NUM_BANKS-1:0][HISTORY-1:0] history_node_r;
  logic            [NUM_BANKS-1:0][HISTORY-1:0] history_leaf_r;
  level_t          [NUM_BANKS-1:0][HISTORY-1:0] history_level_r;
  node_addr_t      [NUM_BANKS-1:0][HISTORY-1:0] history_offset_r;
  model_addr_t     [NUM_BANKS-1:0][HISTORY-1:0] history_position_r;

  // Results
  logic            [NUM_BANKS-1:0]              result_live;
  logic            [NUM_BANKS-1:0]              found_ce;
  logic            [NUM_BANKS-1:0]              found_ue;
  scrub_report_t   [NUM_BANKS-1:0]              bank_report;
  logic                                         report_valid_nxt;
  scrub_report_t                                report_nxt;
  logic                                         report_valid_r;
  scrub_report_t                                report_r;
  logic            [NUM_BANKS-1:0]              count_ce_r;
  logic            [NUM_BANKS-1:0]              count_ue_r;

  // Check the injection request
  assign target_ok = target_exists(
      i_inject_request.lane, i_inject_request.memory, i_inject_request.address
  );
  assign request_ok = i_bank_valid[i_inject_request.bank] &&
      !i_load_claim[i_inject_request.bank] && target_ok;
  assign inject_accept = i_inject_start && (inject_state_r == INJECT_IDLE) && request_ok;
  assign inject_refuse = i_inject_start && (inject_state_r == INJECT_IDLE) && !request_ok;

  // Issue the injection read and write in free cycles of the target RAM
  // Cancel, claim and a bank made invalid stop a write in the cycle they arrive, so none leaves
  // after the abort.
  assign inject_bank = inject_r.bank;
  assign inject_free = i_bank_valid[inject_bank] && !i_load_claim[inject_bank] &&
      !i_inject_cancel && !i_walk_busy[inject_bank][inject_r.memory];
  assign inject_read = (inject_state_r == INJECT_READ) && inject_free &&
      !i_writeback_busy[inject_bank] && (quiet_r[inject_bank] >= QUIET_DRAINED);
  assign inject_write = (inject_state_r == INJECT_WRITE) && inject_free &&
      (quiet_r[inject_bank] >= QUIET_INJECT_GAP);
  assign inject_abort = (inject_state_r != INJECT_IDLE) &&
      (i_inject_cancel || i_load_claim[inject_bank] || !i_bank_valid[inject_bank]);

  always_comb begin
    inject_state_nxt = inject_state_r;
    case (inject_state_r)
      INJECT_IDLE: begin
        if (inject_accept) inject_state_nxt = INJECT_READ;
      end
      INJECT_READ: begin
        if (inject_abort) inject_state_nxt = INJECT_IDLE;
        else if (inject_read) inject_state_nxt = INJECT_WRITE;
      end
      INJECT_WRITE: begin
        if (inject_abort || inject_write) inject_state_nxt = INJECT_IDLE;
      end
      default: inject_state_nxt = INJECT_IDLE;
    endcase
  end

  // Pick the parts of each bank's position that go out this cycle
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      inject_hold[bank] = (inject_state_r != INJECT_IDLE) && (inject_bank == bank_t'(bank));
      sweep_allowed[bank] = i_enable && i_bank_valid[bank] && !i_load_claim[bank] &&
          !i_writeback_busy[bank] && !inject_hold[bank] && (wait_r[bank] == '0);
      leaf_issue[bank] = sweep_allowed[bank] && !leaf_done_r[bank] &&
          !i_walk_busy[bank][LEAF_MEMORY];
      node_issue[bank] = sweep_allowed[bank] && node_active_r[bank] && !node_done_r[bank] &&
          !i_walk_busy[bank][level_r[bank]];
      position_done[bank] = sweep_allowed[bank] && (leaf_done_r[bank] || leaf_issue[bank]) &&
          (!node_active_r[bank] || node_done_r[bank] || node_issue[bank]);
      flush[bank] = i_load_claim[bank] && !flush_sent_r[bank] && (quiet_r[bank] >= QUIET_DRAINED);
    end
  end

  // Step each bank's position
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      position_nxt[bank] = position_r[bank];
      level_nxt[bank] = level_r[bank];
      offset_nxt[bank] = offset_r[bank];
      node_active_nxt[bank] = node_active_r[bank];
      leaf_done_nxt[bank] = leaf_done_r[bank] || leaf_issue[bank];
      node_done_nxt[bank] = node_done_r[bank] || node_issue[bank];
      wait_nxt[bank] = (wait_r[bank] != '0) ? wait_r[bank] - 1'b1 : wait_r[bank];
      sweeps_nxt[bank] = sweeps_r[bank];
      if (i_load_claim[bank]) begin
        position_nxt[bank] = '0;
        level_nxt[bank] = '0;
        offset_nxt[bank] = '0;
        node_active_nxt[bank] = 1'b1;
        leaf_done_nxt[bank] = 1'b0;
        node_done_nxt[bank] = 1'b0;
        wait_nxt[bank] = '0;
      end else if (position_done[bank]) begin
        leaf_done_nxt[bank] = 1'b0;
        node_done_nxt[bank] = 1'b0;
        wait_nxt[bank] = i_interval;
        if (position_r[bank] == LAST_POSITION) begin
          position_nxt[bank] = '0;
          level_nxt[bank] = '0;
          offset_nxt[bank] = '0;
          node_active_nxt[bank] = 1'b1;
          sweeps_nxt[bank] = sweeps_r[bank] + 1'b1;
        end else begin
          position_nxt[bank] = position_r[bank] + 1'b1;
          if (position_r[bank] == LAST_NODE_POSITION) begin
            node_active_nxt[bank] = 1'b0;
          end else if (node_active_r[bank] && offset_r[bank] == level_last(level_r[bank])) begin
            level_nxt[bank]  = level_r[bank] + 1'b1;
            offset_nxt[bank] = '0;
          end else if (node_active_r[bank]) begin
            offset_nxt[bank] = offset_r[bank] + 1'b1;
          end
        end
      end
    end
  end

  // Count cycles since each bank's last command, and hand a claimed bank over
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_command[bank] = leaf_issue[bank] || node_issue[bank] || flush[bank] ||
          ((inject_read || inject_write) && inject_bank == bank_t'(bank));
      if (bank_command[bank]) begin
        quiet_nxt[bank] = quiet_t'(1);
      end else if (quiet_r[bank] != QUIET_FULL) begin
        quiet_nxt[bank] = quiet_r[bank] + 1'b1;
      end else begin
        quiet_nxt[bank] = quiet_r[bank];
      end
      released_nxt[bank] = i_load_claim[bank] && flush_sent_r[bank] &&
          (quiet_r[bank] >= QUIET_FLUSHED);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r <= '0;
      level_r <= '0;
      offset_r <= '0;
      node_active_r <= '1;
      leaf_done_r <= '0;
      node_done_r <= '0;
      wait_r <= '0;
      sweeps_r <= '0;
      quiet_r <= {NUM_BANKS{QUIET_FULL}};
      flush_sent_r <= '0;
      released_r <= '0;
    end else begin
      position_r <= position_nxt;
      level_r <= level_nxt;
      offset_r <= offset_nxt;
      node_active_r <= node_active_nxt;
      leaf_done_r <= leaf_done_nxt;
      node_done_r <= node_done_nxt;
      wait_r <= wait_nxt;
      sweeps_r <= sweeps_nxt;
      quiet_r <= quiet_nxt;
      flush_sent_r <= i_load_claim & (flush_sent_r | flush);
      released_r <= released_nxt;
    end
  end

  // Injection state and status pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_state_r <= INJECT_IDLE;
      inject_done_r <= 1'b0;
      inject_refused_r <= 1'b0;
      inject_aborted_r <= 1'b0;
    end else begin
      inject_state_r <= inject_state_nxt;
      inject_done_r <= inject_write;
      inject_refused_r <= inject_refuse;
      inject_aborted_r <= inject_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inject_accept) begin
      inject_r <= i_inject_request;
    end
  end

  // Shift the issue history
  // A claim kills every read of its bank in flight, so no finding of the old image reaches the
  // logs after the load has started.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_live_r <= '0;
      history_node_r <= '0;
      history_leaf_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int stage = HISTORY - 1; stage > 0; stage--) begin
          history_live_r[bank][stage] <= history_live_r[bank][stage-1] && !i_load_claim[bank];
          history_node_r[bank][stage] <= history_node_r[bank][stage-1];
          history_leaf_r[bank][stage] <= history_leaf_r[bank][stage-1];
        end
        history_live_r[bank][0] <= leaf_issue[bank] || node_issue[bank];
        history_node_r[bank][0] <= node_issue[bank];
        history_leaf_r[bank][0] <= leaf_issue[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int stage = HISTORY - 1; stage > 0; stage--) begin
        history_level_r[bank][stage] <= history_level_r[bank][stage-1];
        history_offset_r[bank][stage] <= history_offset_r[bank][stage-1];
        history_position_r[bank][stage] <= history_position_r[bank][stage-1];
      end
      history_level_r[bank][0] <= level_r[bank];
      history_offset_r[bank][0] <= offset_r[bank];
      history_position_r[bank][0] <= position_r[bank];
    end
  end

  // Name the word of each finding from the history
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      result_live[bank] = history_live_r[bank][HISTORY-1] && !i_load_claim[bank];
      found_ce[bank] = result_live[bank] && i_finding[bank].corrected;
      found_ue[bank] = result_live[bank] && i_finding[bank].uncorrectable;
      bank_report[bank].engine = ENGINE_ID[0];
      bank_report[bank].bank = bank_t'(bank);
      bank_report[bank].lane = i_finding[bank].lane;
      bank_report[bank].syndrome = i_finding[bank].syndrome;
      bank_report[bank].uncorrectable = i_finding[bank].first_uncorrectable;
      if (i_finding[bank].leaf) begin
        bank_report[bank].memory  = LEAF_MEMORY;
        bank_report[bank].address = history_position_r[bank][HISTORY-1];
      end else begin
        bank_report[bank].memory  = history_level_r[bank][HISTORY-1];
        bank_report[bank].address = model_addr_t'(history_offset_r[bank][HISTORY-1]);
      end
    end
  end

  // Report the lowest bank with a finding
  always_comb begin
    report_valid_nxt = 1'b0;
    report_nxt = bank_report[0];
    for (int bank = NUM_BANKS - 1; bank >= 0; bank--) begin
      if (found_ce[bank] || found_ue[bank]) begin
        report_valid_nxt = 1'b1;
        report_nxt = bank_report[bank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
      count_ce_r <= '0;
      count_ue_r <= '0;
    end else begin
      report_valid_r <= report_valid_nxt;
      count_ce_r <= found_ce;
      count_ue_r <= found_ue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_valid_nxt) begin
      report_r <= report_nxt;
    end
  end

  // Outputs
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_command[bank].node_read = node_issue[bank];
      o_command[bank].node_level = level_r[bank];
      o_command[bank].node_address = offset_r[bank];
      o_command[bank].leaf_read = leaf_issue[bank];
      o_command[bank].leaf_address = position_r[bank];
      o_command[bank].flush = flush[bank];
    end
  end

  assign o_inject.read = inject_read;
  assign o_inject.write = inject_write;
  assign o_inject.lane = inject_r.lane;
  assign o_inject.bank = inject_r.bank;
  assign o_inject.memory = inject_r.memory;
  assign o_inject.address = inject_r.address;
  assign o_inject.flip = inject_r.flip;
  assign o_inject_done = inject_done_r;
  assign o_inject_refused = inject_refused_r;
  assign o_inject_aborted = inject_aborted_r;
  assign o_released = released_r & i_load_claim;
  assign o_report_valid = report_valid_r;
  assign o_report = report_r;
  assign o_count_ce = count_ce_r;
  assign o_count_ue = count_ue_r;
  assign o_position = position_r;
  assign o_sweeps = sweeps_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_check
    // Sweep reads go only to a valid bank that no load has claimed
    read_bank_a :
    assert property ((o_command[bank].node_read || o_command[bank].leaf_read) |->
                     i_bank_valid[bank] && !i_load_claim[bank])
    else $error("oph_scrub: sweep read of bank %0d while claimed or invalid", bank);

    // Sweep reads never meet the walk on a RAM
    node_walk_a :
    assert property (o_command[bank].node_read |-> !i_walk_busy[bank][o_command[bank].node_level])
    else
      $error(
          "oph_scrub: node read of bank %0d level %0d with the walk on it",
          bank,
          o_command[bank].node_level
      );

    leaf_walk_a :
    assert property (o_command[bank].leaf_read |-> !i_walk_busy[bank][LEAF_MEMORY])
    else $error("oph_scrub: leaf read of bank %0d with the walk on it", bank);

    // A flush goes out once per claim, after the bank's last read has come back
    flush_a :
    assert property (o_command[bank].flush |->
                     i_load_claim[bank] && quiet_r[bank] >= QUIET_DRAINED &&
                     !o_command[bank].node_read && !o_command[bank].leaf_read)
    else $error("oph_scrub: flush of bank %0d out of turn", bank);

    // Release only after the flush has reached every lane
    released_a :
    assert property (o_released[bank] |->
                     i_load_claim[bank] && flush_sent_r[bank] && quiet_r[bank] >= QUIET_FLUSHED)
    else $error("oph_scrub: bank %0d released before its flush took effect", bank);

    // The lanes' queues of a flushed bank are empty by the release
    release_empty_a :
    assert property (released_nxt[bank] && !released_r[bank] |-> !i_writeback_busy[bank])
    else $error("oph_scrub: bank %0d write-back busy after its flush", bank);

    // A bank free to sweep with its RAMs free finishes its position in that cycle, so a held
    // bank advances within i_interval + 1 cycles
    progress_a :
    assert property (sweep_allowed[bank] && i_walk_busy[bank] == '0 |-> position_done[bank])
    else $error("oph_scrub: bank %0d free but its position did not advance", bank);

    // Every finding comes back for a read of its part
    finding_read_a :
    assert property (i_rst_n && (i_finding[bank].corrected || i_finding[bank].uncorrectable) |->
                     (i_finding[bank].leaf ? history_leaf_r[bank][HISTORY-1] :
                                             history_node_r[bank][HISTORY-1]) &&
                     32'(i_finding[bank].lane) < NUM_LANES)
    else $error("oph_scrub: bank %0d finding with no read of its part", bank);
  end

  // Injection commands go only to a free RAM of a valid, unclaimed bank
  inject_bank_a :
  assert property ((o_inject.read || o_inject.write) |->
                   i_bank_valid[o_inject.bank] && !i_load_claim[o_inject.bank] &&
                   !i_walk_busy[o_inject.bank][o_inject.memory] && !i_inject_cancel)
  else $error("oph_scrub: injection command to a busy, claimed or invalid RAM");

  // The read waits for the bank's sweep reads and queues, the write for the read's data
  inject_read_a :
  assert property (o_inject.read |->
                   !i_writeback_busy[o_inject.bank] && quiet_r[o_inject.bank] >= QUIET_DRAINED)
  else $error("oph_scrub: injection read with sweep reads or write-backs of its bank pending");

  inject_write_a :
  assert property (o_inject.write |-> quiet_r[o_inject.bank] >= QUIET_INJECT_GAP)
  else $error("oph_scrub: injection write too soon after its read");

  inject_status_a :
  assert property ($onehot0({o_inject_done, o_inject_refused, o_inject_aborted}))
  else $error("oph_scrub: two injection status pulses at once");
`endif

endmodule
