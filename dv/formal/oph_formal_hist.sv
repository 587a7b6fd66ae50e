// Histogram proof wrapper

module oph_formal_hist
  import oph_pkg::*;
  import oph_csr_pkg::*;
#(
  parameter int COUNT_W = 3
) (
  input  logic                             i_clk,
  input  logic                             i_rst_n,
  input  logic                             i_decision_valid,
  input  decision_t                        i_decision,
  input  logic      [     NUM_CLASSES-1:0] i_class_en,
  input  logic                             i_write_pending,
  input  logic                             i_write,
  input  logic      [ HIST_REG_ADDR_W-1:0] i_write_address,
  input  csr_data_t                        i_write_data,
  input  csr_strb_t                        i_write_strobe,
  input  logic                             i_read,
  input  logic      [ HIST_REG_ADDR_W-1:0] i_read_address,
  input  class_t                           i_watch_class,
  input  logic      [HIST_WORD_ADDR_W-1:0] i_watch_address,
  output logic                             o_write_hold,
  output logic                             o_read_valid,
  output csr_data_t                        o_read_data,
  output logic                             o_decision_allowed,
  output logic                             o_read_allowed
);

  localparam int STAGES = HIST_UPDATE_CYCLES;
  localparam int SINCE_W = $clog2(EVENT_SLOT_CYCLES + 1);
  localparam logic [SINCE_W-1:0] SINCE_FULL = SINCE_W'(EVENT_SLOT_CYCLES);
  localparam int SWEEP_W = $clog2(HIST_CLEAR_CYCLES + 1);
  localparam logic [SWEEP_W-1:0] SWEEP_CYCLES = SWEEP_W'(HIST_CLEAR_CYCLES);
  localparam int WAIT_W = 5;
  localparam logic [WAIT_W-1:0] READ_WAIT_LIMIT = WAIT_W'(16);
  localparam int HOLD_W = 4;
  localparam logic [HOLD_W-1:0] HOLD_LIMIT = HOLD_W'(HIST_UPDATE_CYCLES);
  localparam logic [HIST_REG_ADDR_W-1:0] ADDRESS_CTRL = HIST_REG_ADDR_W'(HIST_REG_CTRL);

  typedef logic [NUM_CLASSES-1:0] classes_t;
  typedef logic [HIST_WORD_ADDR_W-1:0] word_addr_t;

  oph_hist #(
    .COUNT_W(COUNT_W)
  ) u_hist (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_decision_valid(i_decision_valid),
    .i_decision      (i_decision),
    .i_class_en      (i_class_en),
    .i_write_pending (i_write_pending),
    .i_write         (i_write),
    .i_write_address (i_write_address),
    .i_write_data    (i_write_data),
    .i_write_strobe  (i_write_strobe),
    .o_write_hold    (o_write_hold),
    .i_read          (i_read),
    .i_read_address  (i_read_address),
    .o_read_valid    (o_read_valid),
    .o_read_data     (o_read_data)
  );

  // Memory commands at the wrapper's pins
  classes_t ram_enable;
  classes_t ram_write;
  classes_t ram_writes;
  classes_t ram_reads;

  assign ram_enable = u_hist.ram_enable;
  assign ram_write  = u_hist.ram_write;
  assign ram_writes = ram_enable & ram_write;
  assign ram_reads  = ram_enable & ~ram_write;

  // Space decisions an event slot apart, as the trigger does
  logic [SINCE_W-1:0] since_decision_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_decision_r <= SINCE_FULL;
    end else if (i_decision_valid) begin
      since_decision_r <= SINCE_W'(1);
    end else if (since_decision_r < SINCE_FULL) begin
      since_decision_r <= since_decision_r + 1'b1;
    end
  end

  assign o_decision_allowed = (since_decision_r == SINCE_FULL);

  // Settings and clear of the specification, from the writes alone
  logic write_ctrl;
  logic write_stops;
  logic write_clear;
  logic ref_enable_r;
  logic ref_mode_r;
  logic [NUM_BANKS-1:0] ref_banks_r;
  logic [SWEEP_W-1:0] sweep_left_r;
  logic ref_clearing;

  assign write_ctrl = i_write && (i_write_address == ADDRESS_CTRL);
  assign write_clear = write_ctrl && i_write_strobe[1] && i_write_data[HIST_CTRL_CLEAR];
  assign write_stops = (i_write_strobe[0] && !i_write_data[HIST_CTRL_ENABLE])
      || (i_write_strobe[1] && i_write_data[HIST_CTRL_CLEAR]);
  assign ref_clearing = (sweep_left_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_enable_r <= 1'b0;
      ref_mode_r   <= 1'b0;
      ref_banks_r  <= HIST_BANKS_RESET;
      sweep_left_r <= SWEEP_CYCLES;
    end else begin
      if (write_ctrl && i_write_strobe[0]) begin
        ref_enable_r <= i_write_data[HIST_CTRL_ENABLE];
        ref_mode_r   <= i_write_data[HIST_CTRL_MODE];
        ref_banks_r  <= i_write_data[HIST_CTRL_BANKS+:NUM_BANKS];
      end
      if (write_clear) begin
        sweep_left_r <= SWEEP_CYCLES;
      end else if (ref_clearing) begin
        sweep_left_r <= sweep_left_r - 1'b1;
      end
    end
  end

  // Events that the specification bins, and their target memories
  logic ref_binned;
  classes_t ref_targets;

  assign ref_binned = i_decision_valid && ref_enable_r && ref_banks_r[i_decision.bank]
      && !i_decision.uncorrectable && (i_class_en != '0) && !ref_clearing
      && !u_hist.saturated_r;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ref_targets[c] = ref_mode_r ? i_class_en[c] : (i_decision.class_index == class_t'(c));
    end
  end

  // Follow each binned event for seven cycles
  logic [STAGES:1] pending_r;
  classes_t [STAGES:1] pending_targets_r;
  classes_t read_targets;
  classes_t write_targets;
  logic [STAGES-1:1] updates_open;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      pending_targets_r <= '0;
    end else begin
      pending_r <= {pending_r[STAGES-1:1], ref_binned};
      pending_targets_r <= {pending_targets_r[STAGES-1:1], ref_binned ? ref_targets : '0};
    end
  end

  assign read_targets  = pending_targets_r[4];
  assign write_targets = pending_targets_r[STAGES];
  assign updates_open  = pending_r[STAGES-1:1];

  // Record the word each target read
  word_addr_t [NUM_CLASSES-1:0] read_address_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (read_targets[c]) begin
        read_address_r[c] <= u_hist.ram_address[c];
      end
    end
  end

  // Watch one word of one memory through each sweep
  class_t watch_class_r;
  word_addr_t watch_address_r;
  logic watch_written_r;
  logic sweep_end_r;
  logic watch_write;

  assign watch_write = ref_clearing && ram_writes[watch_class_r]
      && (u_hist.ram_address[watch_class_r] == watch_address_r)
      && (u_hist.ram_write_data[watch_class_r] == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || write_clear) begin
      watch_class_r <= i_watch_class;
      watch_address_r <= i_watch_address;
      watch_written_r <= 1'b0;
      sweep_end_r <= 1'b0;
    end else begin
      watch_written_r <= watch_written_r || watch_write;
      sweep_end_r <= (sweep_left_r == SWEEP_W'(1));
    end
  end

  // Count reads outstanding, cycles waited and memory reads taken by each
  logic read_open_r;
  logic [WAIT_W-1:0] read_wait_r;
  logic host_read_done_r;
  classes_t extra_reads;

  assign o_read_allowed = !read_open_r;
  assign extra_reads = ram_reads & ~read_targets;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_open_r <= 1'b0;
      read_wait_r <= '0;
      host_read_done_r <= 1'b0;
    end else begin
      if (i_read) begin
        read_open_r <= 1'b1;
        read_wait_r <= '0;
        host_read_done_r <= 1'b0;
      end else if (o_read_valid) begin
        read_open_r <= 1'b0;
      end
      if (read_open_r && !o_read_valid && read_wait_r != '1) begin
        read_wait_r <= read_wait_r + 1'b1;
      end
      if (extra_reads != '0) begin
        host_read_done_r <= 1'b1;
      end
    end
  end

  // Count cycles a write is held
  logic [HOLD_W-1:0] hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_write_hold) begin
      hold_r <= '0;
    end else if (hold_r != '1) begin
      hold_r <= hold_r + 1'b1;
    end
  end

  // Stage state of the unit against the followed events
  logic stages_match;
  logic addresses_match;

  always_comb begin
    stages_match = 1'b1;
    addresses_match = 1'b1;
    stages_match &= (u_hist.s1_valid_r == pending_r[1]) && (u_hist.s2_valid_r == pending_r[2])
        && (u_hist.s3_valid_r == pending_r[3]) && (u_hist.s4_valid_r == pending_r[4])
        && (u_hist.s5_valid_r == pending_r[5]) && (u_hist.s6_valid_r == pending_r[6]);
    stages_match &= (!pending_r[1] || u_hist.s1_targets_r == pending_targets_r[1])
        && (!pending_r[2] || u_hist.s2_targets_r == pending_targets_r[2])
        && (!pending_r[3] || u_hist.s3_targets_r == pending_targets_r[3])
        && (!pending_r[4] || u_hist.s4_targets_r == pending_targets_r[4])
        && (!pending_r[5] || u_hist.s5_targets_r == pending_targets_r[5])
        && (!pending_r[6] || u_hist.s6_targets_r == pending_targets_r[6]);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      addresses_match &= !pending_targets_r[4][c]
          || (u_hist.port_address_r[c] == {u_hist.s4_region_r, u_hist.s4_bin_r[c]});
      addresses_match &= !pending_targets_r[5][c]
          || (read_address_r[c] == {u_hist.s5_region_r, u_hist.s5_bin_r[c]});
      addresses_match &= !pending_targets_r[6][c]
          || (read_address_r[c] == {u_hist.s6_region_r, u_hist.s6_bin_r[c]});
    end
  end

  logic spacing_match;
  logic settings_match;
  logic read_match;

  assign spacing_match = (since_decision_r != '0) && (since_decision_r <= SINCE_FULL)
      && (!pending_r[1] || since_decision_r == SINCE_W'(1))
      && (!pending_r[2] || since_decision_r == SINCE_W'(2))
      && (!pending_r[3] || since_decision_r == SINCE_W'(3))
      && (!pending_r[4] || since_decision_r == SINCE_W'(4))
      && (!pending_r[5] || since_decision_r == SINCE_W'(5))
      && (!pending_r[6] || since_decision_r == SINCE_W'(6))
      && (!pending_r[7] || since_decision_r == SINCE_W'(7));
  assign settings_match = (u_hist.enable_r == ref_enable_r)
      && (ref_mode_r ? &u_hist.mode_r : !(|u_hist.mode_r))
      && (u_hist.banks_r == ref_banks_r) && (u_hist.clearing_r == ref_clearing)
      && (u_hist.sweep_r == {(NUM_CLASSES * 3) {ref_clearing}}) && (sweep_left_r <= SWEEP_CYCLES)
      && (!ref_clearing || 32'(u_hist.sweep_address_r) + 32'(sweep_left_r) == HIST_CLEAR_CYCLES)
      && (!ref_clearing || watch_written_r == (u_hist.sweep_address_r > watch_address_r))
      && (!sweep_end_r || !ref_clearing)
      && (!ref_clearing || (pending_r == '0 && (u_hist.port_enable_r & u_hist.port_write_r) == '0))
      && (pending_r[STAGES-1:1] == '0 || !u_hist.saturated_r);
  assign read_match = (32'(u_hist.bin_wait_r) + 32'(u_hist.bin_port_r) + 32'(u_hist.bin_data_r)
                       + 32'(u_hist.read_valid_r) == 32'(read_open_r))
      && (!u_hist.bin_port_r || !host_read_done_r)
      && (!u_hist.bin_data_r || (u_hist.bin_zero_r != host_read_done_r))
      && (!u_hist.bin_wait_r || !host_read_done_r)
      && (!u_hist.bin_wait_r || read_wait_r <= WAIT_W'(2))
      && (!u_hist.bin_port_r || read_wait_r <= WAIT_W'(3))
      && (!u_hist.bin_data_r || read_wait_r <= WAIT_W'(4))
      && (!u_hist.read_valid_r || read_wait_r <= WAIT_W'(5));

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Decisions come at most one per event slot
  decision_spacing_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_decision_valid || o_decision_allowed);

  // The bus completes only an unheld pending write, and sends one read at a time
  write_unheld_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_write || (i_write_pending && !o_write_hold));

  read_single_m :
  assume property (@(posedge i_clk) !i_rst_n || !i_read || !read_open_r);

  // Each binned event reads its targets at t + 4, never delayed by a bin read
  update_read_p :
  assert property (@(posedge i_clk) !i_rst_n || (read_targets & ~ram_reads) == '0);

  // and writes them all at t + 7 to the words read, unless refused whole with SATURATED set
  update_write_p :
  assert property (@(posedge i_clk) !i_rst_n || !pending_r[STAGES] ||
                   ram_writes == (u_hist.saturated_r ? '0 : write_targets));

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class
    update_word_p :
    assert property (@(posedge i_clk) !i_rst_n || !write_targets[c] || !ram_writes[c] ||
                     u_hist.ram_address[c] == read_address_r[c]);
  end

  // No memory is written but by an update at t + 7 or the sweep, so each takes one per event
  update_only_p :
  assert property (@(posedge i_clk) !i_rst_n || ref_clearing ||
                   (ram_writes & ~write_targets) == '0);

  // Other memory reads serve a bin read, one memory read per bin read
  host_read_p :
  assert property (@(posedge i_clk) !i_rst_n || extra_reads == '0 ||
                   (read_open_r && !host_read_done_r &&
                    (extra_reads & (extra_reads - 1'b1)) == '0));

  // The sweep writes 0 to the watched word before CLEARING drops, and CLEARING follows the
  // specification's 256 cycles
  sweep_word_p :
  assert property (@(posedge i_clk) !i_rst_n || !sweep_end_r || ref_clearing || watch_written_r);

  clearing_p :
  assert property (@(posedge i_clk) !i_rst_n || u_hist.clearing_r == ref_clearing);

  sweep_only_p :
  assert property (@(posedge i_clk) !i_rst_n || !ref_clearing ||
                   (ram_writes == '1 && u_hist.ram_write_data == '0));

  // A disable or clear commits only with every update written, and the hold ends
  hold_commit_p :
  assert property (@(posedge i_clk) !i_rst_n || !(write_ctrl && write_stops) ||
                   (updates_open == '0 && !ref_binned));

  hold_bound_p :
  assert property (@(posedge i_clk) !i_rst_n || hold_r <= HOLD_LIMIT);

  // One response per read, within 16 cycles
  read_response_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_read_valid || read_open_r);

  read_wait_p :
  assert property (@(posedge i_clk) !i_rst_n || read_wait_r <= READ_WAIT_LIMIT);

  // Strengthen the induction
  stages_match_p :
  assert property (@(posedge i_clk) !i_rst_n || (stages_match && addresses_match));

  spacing_match_p :
  assert property (@(posedge i_clk) !i_rst_n || spacing_match);

  settings_match_p :
  assert property (@(posedge i_clk) !i_rst_n || settings_match);

  read_match_p :
  assert property (@(posedge i_clk) !i_rst_n || read_match);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Decisions come at most one per event slot
  decision_spacing_m :
  assume property (i_decision_valid |-> o_decision_allowed);

  // The bus completes only an unheld pending write, and sends one read at a time
  write_unheld_m :
  assume property (i_write |-> i_write_pending && !o_write_hold);

  read_single_m :
  assume property (i_read |-> !read_open_r);

  // Each binned event reads its targets at t + 4, never delayed by a bin read
  update_read_p :
  assert property ((read_targets & ~ram_reads) == '0)
  else $error("oph_formal_hist: update read of %b missing, reads %b", read_targets, ram_reads);

  // and writes them all at t + 7 to the words read, unless refused whole with SATURATED set
  update_write_p :
  assert property (pending_r[STAGES] |-> ram_writes == (u_hist.saturated_r ? '0 : write_targets))
  else
    $error(
      "oph_formal_hist: writes %b for targets %b, saturated %0d",
      ram_writes,
      write_targets,
      u_hist.saturated_r
    );

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_class
    update_word_p :
    assert property (write_targets[c] && ram_writes[c] |->
                     u_hist.ram_address[c] == read_address_r[c])
    else
      $error(
        "oph_formal_hist: class %0d wrote word %0d after reading %0d",
        c,
        u_hist.ram_address[c],
        read_address_r[c]
      );
  end

  // No memory is written but by an update at t + 7 or the sweep, so each takes one per event
  update_only_p :
  assert property (!ref_clearing |-> (ram_writes & ~write_targets) == '0)
  else $error("oph_formal_hist: writes %b outside an update", ram_writes);

  // Other memory reads serve a bin read, one memory read per bin read
  host_read_p :
  assert property (extra_reads != '0 |-> read_open_r && !host_read_done_r && $onehot(extra_reads))
  else $error("oph_formal_hist: memory reads %b without a bin read", extra_reads);

  // The sweep writes 0 to the watched word before CLEARING drops, and CLEARING follows the
  // specification's 256 cycles
  sweep_word_p :
  assert property (sweep_end_r && !ref_clearing |-> watch_written_r)
  else
    $error("oph_formal_hist: sweep missed word %0d of class %0d", watch_address_r, watch_class_r);

  clearing_p :
  assert property (u_hist.clearing_r == ref_clearing)
  else
    $error("oph_formal_hist: CLEARING %0d, %0d sweep cycles left", u_hist.clearing_r, sweep_left_r);

  sweep_only_p :
  assert property (ref_clearing |-> ram_writes == '1 && u_hist.ram_write_data == '0)
  else $error("oph_formal_hist: sweep cycle without a zero write to every memory");

  // A disable or clear commits only with every update written, and the hold ends
  hold_commit_p :
  assert property (write_ctrl && write_stops |-> updates_open == '0 && !ref_binned)
  else $error("oph_formal_hist: disable or clear committed with updates open");

  hold_bound_p :
  assert property (hold_r <= HOLD_LIMIT)
  else $error("oph_formal_hist: write held %0d cycles", hold_r);

  // One response per read, within 16 cycles
  read_response_p :
  assert property (o_read_valid |-> read_open_r)
  else $error("oph_formal_hist: read response without a read");

  read_wait_p :
  assert property (read_wait_r <= READ_WAIT_LIMIT)
  else $error("oph_formal_hist: read waited %0d cycles", read_wait_r);

  // Unit state against the followed events
  stages_match_p :
  assert property (stages_match && addresses_match)
  else $error("oph_formal_hist: stage state apart from the followed events");

  spacing_match_p :
  assert property (spacing_match)
  else $error("oph_formal_hist: followed events apart from the decision spacing");

  settings_match_p :
  assert property (settings_match)
  else $error("oph_formal_hist: settings or sweep apart from the written values");

  read_match_p :
  assert property (read_match)
  else $error("oph_formal_hist: read state apart from the outstanding read");
`endif

endmodule
