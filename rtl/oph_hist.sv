// Score histograms

module oph_hist
  import oph_pkg::*;
  import oph_csr_pkg::*;
#(
  parameter int COUNT_W = HIST_COUNT_W
) (
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_decision_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // The histograms take the region, bank, winner, scores and error flag of a decision.
  input  decision_t                       i_decision,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [    NUM_CLASSES-1:0] i_class_en,
  input  logic                            i_write_pending,
  input  logic                            i_write,
  input  logic      [HIST_REG_ADDR_W-1:0] i_write_address,
  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the writable registers are dropped.
  input  csr_data_t                       i_write_data,
  /* verilator lint_on UNUSEDSIGNAL */
  input  csr_strb_t                       i_write_strobe,
  output logic                            o_write_hold,
  input  logic                            i_read,
  input  logic      [HIST_REG_ADDR_W-1:0] i_read_address,
  output logic                            o_read_valid,
  output csr_data_t                       o_read_data
);

  localparam int WORD_W = 32;
  localparam int ADDR_W = HIST_WORD_ADDR_W;
  // Address bit that marks a HIST_BIN read
  localparam int BIN_SELECT = $clog2(HIST_REG_BIN);
  localparam int PAGE_CLASS_LSB = 0;
  localparam int PAGE_REGION_LSB = 8;
  localparam int STATUS_CLEARING = 0;
  localparam int STATUS_SATURATED = 1;
  // Longest wait of a bin read for its response, outside a clear
  localparam int READ_WAIT_LIMIT = 16;

  typedef logic [HIST_BIN_W-1:0] bin_t;
  typedef logic [ADDR_W-1:0] word_addr_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [HIST_SHIFT_W-1:0] shift_t;
  typedef logic [NUM_CLASSES-1:0] classes_t;
  typedef logic [HIST_REG_ADDR_W-1:0] reg_addr_t;

  localparam reg_addr_t ADDRESS_CTRL = reg_addr_t'(HIST_REG_CTRL);
  localparam reg_addr_t ADDRESS_STATUS = reg_addr_t'(HIST_REG_STATUS);
  localparam reg_addr_t ADDRESS_EVENTS = reg_addr_t'(HIST_REG_EVENTS);
  localparam reg_addr_t ADDRESS_PAGE = reg_addr_t'(HIST_REG_PAGE);
  localparam shift_t SHIFT_LIMIT = shift_t'(HIST_SHIFT_MAX);
  localparam word_addr_t SWEEP_LAST = word_addr_t'(HIST_WORDS - 1);

  if (COUNT_W < 2 || COUNT_W > WORD_W) begin : gen_count_check
    $error("oph_hist: COUNT_W must be 2 to %0d, got %0d", WORD_W, COUNT_W);
  end

  if (HIST_WORDS != 2 ** ADDR_W || HIST_REG_BIN != 2 ** BIN_SELECT || HIST_BINS != HIST_REG_BIN)
  begin : gen_map_check
    $error("oph_hist: the bin window and the memory address must be powers of two");
  end

  // Settings
  logic enable_r;
  // Copies of MODE per class: the first steers the target, and each other one a slice of the score
  localparam int SCORE_SLICES = 4;
  localparam int MODE_COPIES = 1 + SCORE_SLICES;
  logic [NUM_CLASSES-1:0][MODE_COPIES-1:0] mode_r;
  logic [NUM_BANKS-1:0] banks_r;
  class_t page_class_r;
  region_t page_region_r;
  score_t [NUM_REGIONS-1:0] base_r;
  shift_t [NUM_REGIONS-1:0] shift_r;

  // Status and clear sweep
  logic clearing_r;
  logic saturated_r;
  count_t events_r;
  // Three copies of CLEARING per memory, each steering a third of its own memory's pins
  localparam int SWEEP_COPIES = 3;
  localparam int HALF_WORD = WORD_W / 2;
  logic [NUM_CLASSES-1:0][SWEEP_COPIES-1:0] sweep_r;
  word_addr_t sweep_address_r;
  logic sweep_last;

  // Register words
  csr_data_t ctrl_word;
  csr_data_t status_word;
  csr_data_t events_word;
  csr_data_t page_word;
  csr_data_t [NUM_REGIONS-1:0] base_word;
  csr_data_t [NUM_REGIONS-1:0] shift_word;
  csr_data_t register_word;

  // Writes
  logic write_ctrl;
  logic write_page;
  logic [NUM_REGIONS-1:0] write_base;
  logic [NUM_REGIONS-1:0] write_shift;
  csr_strb_t ctrl_bytes;
  csr_strb_t page_bytes;
  csr_strb_t [NUM_REGIONS-1:0] base_bytes;
  csr_strb_t [NUM_REGIONS-1:0] shift_bytes;
  shift_t shift_written;
  logic clear_start;

  // Write hold
  logic ctrl_pending;
  logic stops_counting;
  logic updates_pending;

  // Event at the trigger, cycle t
  logic bank_selected;
  logic eligible;
  classes_t targets;
  score_t [NUM_CLASSES-1:0] target_scores;

  // Stage 1, t + 1: scores and the region's settings
  logic s1_valid_r;
  classes_t s1_targets_r;
  region_t s1_region_r;
  score_t [NUM_CLASSES-1:0] s1_score_r;
  score_t s1_base_r;
  shift_t s1_shift_r;

  // Stages 2 and 3, t + 2 and t + 3: difference, quotient and bin inside oph_hist_bin
  logic s2_valid_r;
  classes_t s2_targets_r;
  region_t s2_region_r;
  logic s3_valid_r;
  classes_t s3_targets_r;
  region_t s3_region_r;
  bin_t [NUM_CLASSES-1:0] bin;

  // Stage 4, t + 4: memory read
  logic s4_valid_r;
  classes_t s4_targets_r;
  region_t s4_region_r;
  bin_t [NUM_CLASSES-1:0] s4_bin_r;

  // Stage 5, t + 5: memory output
  logic s5_valid_r;
  classes_t s5_targets_r;
  region_t s5_region_r;
  bin_t [NUM_CLASSES-1:0] s5_bin_r;

  // Stage 6, t + 6: registered counts, check and increment
  logic s6_valid_r;
  classes_t s6_targets_r;
  region_t s6_region_r;
  bin_t [NUM_CLASSES-1:0] s6_bin_r;
  count_t [NUM_CLASSES-1:0] count_r;
  classes_t at_limit;
  logic events_at_limit;
  logic refuse;
  logic accept;

  // Memory ports, registered, with the sweep laid over them
  classes_t update_read;
  classes_t update_write;
  classes_t host_read;
  classes_t port_enable_nxt;
  word_addr_t [NUM_CLASSES-1:0] port_address_nxt;
  word_t [NUM_CLASSES-1:0] port_data_nxt;
  classes_t port_enable_r;
  classes_t port_write_r;
  word_addr_t [NUM_CLASSES-1:0] port_address_r;
  word_t [NUM_CLASSES-1:0] port_data_r;
  classes_t ram_enable;
  classes_t ram_write;
  word_addr_t [NUM_CLASSES-1:0] ram_address;
  word_t [NUM_CLASSES-1:0] ram_write_data;
  word_t [NUM_CLASSES-1:0] ram_read_data;

  // Host reads
  logic read_bin;
  logic bin_wait_r;
  class_t bin_class_r;
  word_addr_t bin_address_r;
  logic bin_busy;
  logic bin_grant;
  logic bin_port_r;
  logic bin_zero_r;
  logic bin_data_r;
  logic read_valid_r;
  csr_data_t read_data_r;

  // Form the register words
  always_comb begin
    ctrl_word = '0;
    ctrl_word[HIST_CTRL_ENABLE] = enable_r;
    ctrl_word[HIST_CTRL_MODE] = mode_r[0][0];
    ctrl_word[HIST_CTRL_BANKS+:NUM_BANKS] = banks_r;

    status_word = '0;
    status_word[STATUS_CLEARING] = clearing_r;
    status_word[STATUS_SATURATED] = saturated_r;

    events_word = csr_data_t'(events_r);

    page_word = '0;
    page_word[PAGE_CLASS_LSB+:CLASS_W] = page_class_r;
    page_word[PAGE_REGION_LSB+:REGION_W] = page_region_r;

    for (int r = 0; r < NUM_REGIONS; r++) begin
      base_word[r]  = csr_data_t'(base_r[r]);
      shift_word[r] = csr_data_t'(shift_r[r]);
    end
  end

  // Decode writes
  assign write_ctrl = i_write && (i_write_address == ADDRESS_CTRL);
  assign write_page = i_write && (i_write_address == ADDRESS_PAGE);

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : gen_region_write
    assign write_base[r]  = i_write && (i_write_address == reg_addr_t'(HIST_REG_BASE + r));
    assign write_shift[r] = i_write && (i_write_address == reg_addr_t'(HIST_REG_SHIFT + r));
  end

  // Enable each register byte by its own strobe
  // A strobe bit feeds one gate per register rather than a select per bit, which keeps the
  // bus's strobe register within its load limit.
  assign ctrl_bytes = write_ctrl ? i_write_strobe : '0;
  assign page_bytes = write_page ? i_write_strobe : '0;

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : gen_region_bytes
    assign base_bytes[r]  = write_base[r] ? i_write_strobe : '0;
    assign shift_bytes[r] = write_shift[r] ? i_write_strobe : '0;
  end

  // Store a shift above 24 as 24
  assign shift_written = (i_write_data[HIST_SHIFT_W-1:0] > SHIFT_LIMIT) ? SHIFT_LIMIT :
      i_write_data[HIST_SHIFT_W-1:0];

  // CLEAR reads 0, so only a write of 1 starts a clear
  assign clear_start = ctrl_bytes[HIST_CTRL_CLEAR/8] && i_write_data[HIST_CTRL_CLEAR];

  // Settings registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      mode_r <= '0;
      banks_r <= HIST_BANKS_RESET;
      page_class_r <= '0;
      page_region_r <= '0;
      base_r <= '0;
      shift_r <= '0;
    end else begin
      if (ctrl_bytes[HIST_CTRL_ENABLE/8]) begin
        enable_r <= i_write_data[HIST_CTRL_ENABLE];
      end
      if (ctrl_bytes[HIST_CTRL_MODE/8]) begin
        mode_r <= {(NUM_CLASSES * MODE_COPIES) {i_write_data[HIST_CTRL_MODE]}};
      end
      if (ctrl_bytes[HIST_CTRL_BANKS/8]) begin
        banks_r <= i_write_data[HIST_CTRL_BANKS+:NUM_BANKS];
      end
      if (page_bytes[PAGE_CLASS_LSB/8]) begin
        page_class_r <= i_write_data[PAGE_CLASS_LSB+:CLASS_W];
      end
      if (page_bytes[PAGE_REGION_LSB/8]) begin
        page_region_r <= i_write_data[PAGE_REGION_LSB+:REGION_W];
      end
      for (int r = 0; r < NUM_REGIONS; r++) begin
        for (int b = 0; b < SCORE_W; b++) begin
          if (base_bytes[r][b/8]) begin
            base_r[r][b] <= i_write_data[b];
          end
        end
        if (shift_bytes[r][0]) begin
          shift_r[r] <= shift_written;
        end
      end
    end
  end

  // Hold a write that stops counting until every update is written
  // An event binned in the cycle of the commit would be read before the sweep and written
  // after it, so an event at the input holds the write as well.
  assign ctrl_pending = i_write_pending && (i_write_address == ADDRESS_CTRL);
  assign stops_counting =
      (i_write_strobe[HIST_CTRL_ENABLE/8] && !i_write_data[HIST_CTRL_ENABLE])
      || (i_write_strobe[HIST_CTRL_CLEAR/8] && i_write_data[HIST_CTRL_CLEAR]);
  assign updates_pending = eligible || s1_valid_r || s2_valid_r || s3_valid_r || s4_valid_r
      || s5_valid_r || s6_valid_r;
  assign o_write_hold = ctrl_pending && stops_counting && updates_pending;

  // Select the event's targets and scores
  assign bank_selected = banks_r[i_decision.bank];
  assign eligible = i_decision_valid && enable_r && bank_selected && !i_decision.uncorrectable
      && (i_class_en != '0) && !clearing_r && !saturated_r;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      targets[c] = mode_r[c][0] ? i_class_en[c] : (i_decision.class_index == class_t'(c));
      for (int b = 0; b < SCORE_W; b++) begin
        target_scores[c][b] = mode_r[c][1+b*SCORE_SLICES/SCORE_W] ? i_decision.scores[c][b] :
            i_decision.score[b];
      end
    end
  end

  // Advance the valid bits and targets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      s3_valid_r   <= 1'b0;
      s4_valid_r   <= 1'b0;
      s5_valid_r   <= 1'b0;
      s6_valid_r   <= 1'b0;
      s1_targets_r <= '0;
      s2_targets_r <= '0;
      s3_targets_r <= '0;
      s4_targets_r <= '0;
      s5_targets_r <= '0;
      s6_targets_r <= '0;
    end else begin
      s1_valid_r   <= eligible;
      s2_valid_r   <= s1_valid_r;
      s3_valid_r   <= s2_valid_r;
      s4_valid_r   <= s3_valid_r;
      s5_valid_r   <= s4_valid_r;
      s6_valid_r   <= s5_valid_r;
      s1_targets_r <= targets;
      s2_targets_r <= s1_targets_r;
      s3_targets_r <= s2_targets_r;
      s4_targets_r <= s3_targets_r;
      s5_targets_r <= s4_targets_r;
      s6_targets_r <= s5_targets_r;
    end
  end

  // Carry the event's data
  // The data registers load in every cycle and are used only under their valid bits.
  always_ff @(posedge i_clk) begin
    s1_region_r <= i_decision.region;
    s1_score_r <= target_scores;
    s1_base_r <= base_r[i_decision.region];
    s1_shift_r <= shift_r[i_decision.region];

    s2_region_r <= s1_region_r;
    s3_region_r <= s2_region_r;
    s4_region_r <= s3_region_r;
    s5_region_r <= s4_region_r;
    s6_region_r <= s5_region_r;

    s4_bin_r <= bin;
    s5_bin_r <= s4_bin_r;
    s6_bin_r <= s5_bin_r;
  end

  // Find each class's bin
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_bin
    oph_hist_bin u_bin (
      .i_clk  (i_clk),
      .i_score(s1_score_r[c]),
      .i_base (s1_base_r),
      .i_shift(s1_shift_r),
      .o_bin  (bin[c])
    );
  end

  // Register the counts read
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      count_r[c] <= ram_read_data[c][COUNT_W-1:0];
    end
  end

  // Check the event's counts as a whole
  // An event with any target bin or the event count at its limit is dropped whole.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      at_limit[c] = s6_targets_r[c] && (count_r[c] == '1);
    end
  end

  assign events_at_limit = (events_r == '1);
  assign refuse = s6_valid_r && ((at_limit != '0) || events_at_limit);
  assign accept = s6_valid_r && (at_limit == '0) && !events_at_limit;

  // Count events, and stop at the first refused one
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_start) begin
      events_r <= '0;
      saturated_r <= 1'b0;
    end else begin
      if (accept) begin
        events_r <= events_r + 1'b1;
      end
      if (refuse) begin
        saturated_r <= 1'b1;
      end
    end
  end

  // Sweep every word from the BVALID cycle of a clear, or from the first cycle after reset
  assign sweep_last = (sweep_address_r == SWEEP_LAST);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_start) begin
      clearing_r <= 1'b1;
      sweep_r <= '1;
      sweep_address_r <= '0;
    end else if (clearing_r) begin
      if (sweep_last) begin
        clearing_r <= 1'b0;
        sweep_r <= '0;
      end else begin
        sweep_address_r <= sweep_address_r + 1'b1;
      end
    end
  end

  // Take a bin read into a free cycle of its memory
  // Updates of an event use a memory at t + 4 and t + 7 only, so a read waits at most one
  // cycle. During a clear it is answered with 0 at once.
  assign read_bin = i_read && i_read_address[BIN_SELECT];

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      update_read[c]  = s3_valid_r && s3_targets_r[c];
      update_write[c] = s6_valid_r && s6_targets_r[c];
    end
  end

  assign bin_busy  = update_read[bin_class_r] || update_write[bin_class_r];
  assign bin_grant = bin_wait_r && !clearing_r && !bin_busy;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      host_read[c] = bin_grant && (bin_class_r == class_t'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_wait_r   <= 1'b0;
      bin_port_r   <= 1'b0;
      bin_data_r   <= 1'b0;
      read_valid_r <= 1'b0;
    end else begin
      bin_wait_r   <= read_bin || (bin_wait_r && !bin_grant && !clearing_r);
      bin_port_r   <= bin_grant;
      bin_data_r   <= bin_port_r;
      read_valid_r <= (i_read && !read_bin) || (bin_wait_r && clearing_r) || bin_data_r;
    end
  end

  // Sample the page when the read arrives
  always_ff @(posedge i_clk) begin
    if (read_bin) begin
      bin_class_r   <= page_class_r;
      bin_address_r <= {page_region_r, i_read_address[HIST_BIN_W-1:0]};
    end
    if (bin_port_r) begin
      bin_zero_r <= clearing_r;
    end
  end

  // Select a settings or status word
  always_comb begin
    register_word = '0;
    if (i_read_address == ADDRESS_CTRL) begin
      register_word = ctrl_word;
    end
    if (i_read_address == ADDRESS_STATUS) begin
      register_word = status_word;
    end
    if (i_read_address == ADDRESS_EVENTS) begin
      register_word = events_word;
    end
    if (i_read_address == ADDRESS_PAGE) begin
      register_word = page_word;
    end
    for (int r = 0; r < NUM_REGIONS; r++) begin
      if (i_read_address == reg_addr_t'(HIST_REG_BASE + r)) begin
        register_word = base_word[r];
      end
      if (i_read_address == reg_addr_t'(HIST_REG_SHIFT + r)) begin
        register_word = shift_word[r];
      end
    end
  end

  // Register the response
  // A bin read whose memory cycle fell in the first cycle of a clear returns 0, as the sweep
  // took that cycle.
  always_ff @(posedge i_clk) begin
    if (i_read && !read_bin) begin
      read_data_r <= register_word;
    end else if (bin_wait_r && clearing_r) begin
      read_data_r <= '0;
    end else if (bin_data_r) begin
      read_data_r <= bin_zero_r ? '0 : ram_read_data[bin_class_r];
    end
  end

  assign o_read_valid = read_valid_r;
  assign o_read_data  = read_data_r;

  // Choose each memory's next command, updates first
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      port_enable_nxt[c] = (update_write[c] && accept) || update_read[c] || host_read[c];
      if (update_write[c]) begin
        port_address_nxt[c] = {s6_region_r, s6_bin_r[c]};
      end else if (update_read[c]) begin
        port_address_nxt[c] = {s3_region_r, bin[c]};
      end else begin
        port_address_nxt[c] = bin_address_r;
      end
      port_data_nxt[c] = word_t'(count_t'(count_r[c] + 1'b1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_enable_r <= '0;
      port_write_r  <= '0;
    end else begin
      port_enable_r <= port_enable_nxt;
      port_write_r  <= update_write;
    end
  end

  always_ff @(posedge i_clk) begin
    port_address_r <= port_address_nxt;
    port_data_r <= port_data_nxt;
  end

  // Lay the sweep over the ports
  // The sweep must write in the BVALID cycle of its clear, one cycle after the commit, so it
  // drives the memories from its own registers rather than through the port registers.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      ram_enable[c] = sweep_r[c][0] || port_enable_r[c];
      ram_write[c] = sweep_r[c][0] || port_write_r[c];
      ram_address[c] = sweep_r[c][0] ? sweep_address_r : port_address_r[c];
      ram_write_data[c][HALF_WORD-1:0] = sweep_r[c][1] ? '0 : port_data_r[c][HALF_WORD-1:0];
      ram_write_data[c][WORD_W-1:HALF_WORD] = sweep_r[c][2] ? '0 :
          port_data_r[c][WORD_W-1:HALF_WORD];
    end
  end

  // One memory per class, region by bin
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_memory
    oph_ram_sp #(
      .WORDS(HIST_WORDS),
      .WIDTH(WORD_W)
    ) u_ram (
      .i_clk       (i_clk),
      .i_enable    (ram_enable[c]),
      .i_write     (ram_write[c]),
      .i_address   (ram_address[c]),
      .i_write_data(ram_write_data[c]),
      .o_read_data (ram_read_data[c])
    );
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  // Bin of the specification's rule, in integers
  function automatic int rule_bin(input score_t score, input score_t base, input shift_t shift);
    int difference;
    int quotient;
    int rule;
    difference = int'(score) - int'(base);
    quotient   = difference >>> shift;
    if (difference < 0) begin
      rule = 0;
    end else if (quotient >= HIST_BINS - 2) begin
      rule = HIST_BINS - 1;
    end else begin
      rule = quotient + 1;
    end
    return rule;
  endfunction

  // Carry the rule's inputs to the bin's stage, so that its check and message read one cycle
  score_t [NUM_CLASSES-1:0] rule_score_r[2:3];
  score_t rule_base_r[2:3];
  shift_t rule_shift_r[2:3];
  int rule_bins[NUM_CLASSES];

  always_ff @(posedge i_clk) begin
    rule_score_r[2] <= s1_score_r;
    rule_base_r[2]  <= s1_base_r;
    rule_shift_r[2] <= s1_shift_r;
    rule_score_r[3] <= rule_score_r[2];
    rule_base_r[3]  <= rule_base_r[2];
    rule_shift_r[3] <= rule_shift_r[2];
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rule_bins[c] = rule_bin(rule_score_r[3][c], rule_base_r[3], rule_shift_r[3]);
    end
  end

  // Count the cycles out of reset
  // Bit n is set once reset was high in each of the last n + 1 cycles. A check that looks n
  // cycles back waits for bit n - 1, because the disable covers the current edge only.
  logic [2:0] after_reset_r;

  always_ff @(posedge i_clk) begin
    after_reset_r <= i_rst_n ? {after_reset_r[1:0], 1'b1} : '0;
  end

  // Reads outstanding and cycles waited
  int reads_open_r;
  int read_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r <= 0;
      read_wait_r  <= 0;
    end else begin
      reads_open_r <= reads_open_r + int'(i_read) - int'(o_read_valid);
      read_wait_r  <= (reads_open_r + int'(i_read) - int'(o_read_valid) == 0) ? 0 : read_wait_r + 1;
    end
  end

  // Decisions come at most one per event slot
  decision_spacing_a :
  assert property (i_rst_n && i_decision_valid |=> !i_decision_valid [* (EVENT_SLOT_CYCLES - 1)])
  else $error("oph_hist: decisions closer than %0d cycles", EVENT_SLOT_CYCLES);

  // The bus completes a write only when it is not held
  write_unheld_a :
  assert property (i_write |-> i_write_pending && !o_write_hold)
  else $error("oph_hist: write committed while held");

  // A write that stops counting commits with no update to write
  held_commit_a :
  assert property (i_write && (i_write_address == ADDRESS_CTRL) && stops_counting |->
                   !updates_pending)
  else $error("oph_hist: disable or clear committed with updates pending");

  // Every target bin follows the rule
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : gen_bin_check
    bin_rule_a :
    assert property (s3_valid_r && s3_targets_r[c] |-> int'(bin[c]) == rule_bins[c])
    else
      $error(
        "oph_hist: class %0d score %0d base %0d shift %0d in bin %0d, the rule gives %0d",
        c,
        $sampled(rule_score_r[3][c]),
        $sampled(rule_base_r[3]),
        $sampled(rule_shift_r[3]),
        $sampled(bin[c]),
        $sampled(rule_bins[c])
      );

    // The write goes to the word that the event read, three cycles earlier
    update_address_a :
    assert property (after_reset_r[2] && port_enable_r[c] && port_write_r[c] |->
                     port_address_r[c] == $past(
      port_address_r[c], 3
    ))
    else $error("oph_hist: class %0d update written to another word than it read", c);
  end

  // Each event reads its targets at t + 4 and writes them at t + 7, unless it is refused
  update_read_a :
  assert property (i_rst_n && eligible |-> ##4
                   ((port_enable_r & ~port_write_r & $past(
    targets, 4
  )) == $past(
    targets, 4
  )))
  else $error("oph_hist: event's update read missing or delayed");

  update_written_a :
  assert property (i_rst_n && eligible |-> ##HIST_UPDATE_CYCLES
                   ((port_enable_r & port_write_r) ==
                    (saturated_r ? '0 : $past(
    targets, HIST_UPDATE_CYCLES
  ))))
  else $error("oph_hist: event's update write missing, extra or delayed");

  // No other command writes a memory, so each takes one update per event
  update_only_write_a :
  assert property (after_reset_r[0] && (port_enable_r & port_write_r) != '0 |-> $past(
    s6_valid_r
  ) && (port_enable_r & port_write_r & ~$past(
    s6_targets_r
  )) == '0)
  else $error("oph_hist: memory write outside an event's update");

  update_one_read_a :
  assert property (after_reset_r[0] |-> (port_enable_r & ~port_write_r) == ($past(
    update_read
  ) | $past(
    host_read
  )) && ($past(
    update_read & host_read
  ) == '0))
  else $error("oph_hist: memory read outside an update or a bin read");

  // An event is dropped whole, with SATURATED set
  refuse_whole_a :
  assert property (i_rst_n && refuse |=> saturated_r && events_r == $past(events_r))
  else $error("oph_hist: refused event counted");

  events_limit_a :
  assert property (accept |-> events_r != '1)
  else $error("oph_hist: event count passed its limit");

  // The sweep runs from word 0 to the last word in consecutive cycles, alone on the memories
  sweep_start_a :
  assert property (i_rst_n && clear_start |=> clearing_r && sweep_address_r == '0)
  else $error("oph_hist: clear did not start its sweep at word 0");

  sweep_step_a :
  assert property (i_rst_n && clearing_r && !sweep_last && !clear_start |=>
                   clearing_r && sweep_address_r == $past(
    sweep_address_r
  ) + 1'b1)
  else $error("oph_hist: sweep skipped a word");

  sweep_end_a :
  assert property (i_rst_n && !clearing_r && !clear_start |=> !clearing_r)
  else $error("oph_hist: clearing rose without a clear");

  sweep_copies_a :
  assert property (sweep_r == {(NUM_CLASSES * SWEEP_COPIES) {clearing_r}})
  else $error("oph_hist: sweep copies differ from CLEARING");

  mode_copies_a :
  assert property (mode_r == {(NUM_CLASSES * MODE_COPIES) {mode_r[0][0]}})
  else $error("oph_hist: MODE copies differ");

  sweep_alone_a :
  assert property (clearing_r |-> !updates_pending && (port_enable_r & port_write_r) == '0)
  else $error("oph_hist: update in flight during a clear");

  reset_sweep_a :
  assert property (!$past(i_rst_n) |-> clearing_r && sweep_address_r == '0)
  else $error("oph_hist: reset did not start the sweep");

  // Settings keep their limits
  shift_limit_a :
  assert property (shift_r[0] <= SHIFT_LIMIT && shift_r[1] <= SHIFT_LIMIT &&
                   shift_r[2] <= SHIFT_LIMIT && shift_r[3] <= SHIFT_LIMIT)
  else $error("oph_hist: shift stored above %0d", HIST_SHIFT_MAX);

  // One response per read, within the wait limit
  read_single_a :
  assert property (i_read |-> reads_open_r == 0)
  else $error("oph_hist: read while another is outstanding");

  read_response_a :
  assert property (o_read_valid |-> reads_open_r == 1)
  else $error("oph_hist: read response without a read");

  read_wait_a :
  assert property (read_wait_r <= READ_WAIT_LIMIT)
  else $error("oph_hist: read waited %0d cycles", read_wait_r);

  bin_clearing_a :
  assert property (i_rst_n && bin_data_r && bin_zero_r |-> ##1 o_read_valid && o_read_data == '0)
  else $error("oph_hist: bin read during a clear returned a count");
`endif

endmodule
