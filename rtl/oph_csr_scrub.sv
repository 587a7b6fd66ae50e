// Scrub control and error injection registers

module oph_csr_scrub
  import oph_pkg::*;
  import oph_csr_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
) (
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_write,
  input  csr_addr_t                               i_write_address,
  input  csr_data_t                               i_write_data,
  input  csr_strb_t                               i_write_strobe,
  input  csr_slices_t                             i_read,
  input  csr_addr_t                               i_read_address,
  output csr_data_t                               o_read_data,
  input  scrub_positions_t                        i_scrub_position,
  input  scrub_sweeps_t                           i_scrub_sweeps,
  output logic                                    o_scrub_enable,
  output logic             [SCRUB_INTERVAL_W-1:0] o_scrub_interval,
  output logic             [     NUM_ENGINES-1:0] o_inject_start,
  output inject_request_t                         o_inject_request,
  output logic                                    o_inject_cancel,
  input  logic             [     NUM_ENGINES-1:0] i_inject_done,
  input  logic             [     NUM_ENGINES-1:0] i_inject_refused,
  input  logic             [     NUM_ENGINES-1:0] i_inject_aborted
);

  typedef logic [NODE_W-1:0] flip_t;

  // Copies of the bit positions for the flip decode, each serving a span of the word
  localparam int FLIP_COPIES = 2;
  localparam int FLIP_SPAN = (NODE_W + FLIP_COPIES - 1) / FLIP_COPIES;

  // Write selects
  csr_data_t write_bits;
  logic select_scrub_ctrl;
  logic select_where;
  logic select_bits;
  logic select_inject_ctrl;
  logic go;
  logic cancel;

  // Registers in their read layout, and with a write merged in
  csr_data_t scrub_ctrl_word;
  csr_data_t bits_word;
  csr_data_t control_word;
  csr_data_t where_merged;
  csr_data_t bits_merged;

  // Scrub control
  logic scrub_enable_r;
  logic [SCRUB_INTERVAL_W-1:0] scrub_interval_r;

  // Injection target and bits
  logic where_engine_r;
  bank_t where_bank_r;
  lane_index_t where_lane_r;
  memory_t where_memory_r;
  model_addr_t where_address_r;
  bit_position_t first_r;
  bit_position_t second_r;
  logic two_r;
  bit_position_t [FLIP_COPIES-1:0] first_flip_r;
  bit_position_t [FLIP_COPIES-1:0] second_flip_r;
  logic [FLIP_COPIES-1:0] two_flip_r;

  // Injection request and state
  logic pending;
  logic lane_ok;
  logic address_ok;
  logic bits_ok;
  logic request_ok;
  logic [BIT_POSITION_W:0] word_width;
  flip_t flip;
  logic go_taken;
  logic [NUM_ENGINES-1:0] inject_start_r;
  inject_request_t inject_request_r;
  logic inject_cancel_r;
  inject_state_e state_r;
  inject_state_e state_nxt;

  // Read
  csr_data_t read_value;
  csr_data_t read_data_r;

  // Decode the write address
  assign write_bits = i_write_data & strobe_mask(i_write_strobe);
  assign select_scrub_ctrl = i_write && (i_write_address == OFFSET_SCRUB_CTRL);
  assign select_where = i_write && (i_write_address == OFFSET_ECC_INJECT_WHERE);
  assign select_bits = i_write && (i_write_address == OFFSET_ECC_INJECT_BITS);
  assign select_inject_ctrl = i_write && (i_write_address == OFFSET_ECC_INJECT_CTRL);
  assign cancel = select_inject_ctrl && write_bits[ECC_INJECT_CTRL_CANCEL];
  assign go = select_inject_ctrl && write_bits[ECC_INJECT_CTRL_GO] &&
      !write_bits[ECC_INJECT_CTRL_CANCEL];

  // Lay out the registers as they read
  always_comb begin
    scrub_ctrl_word = '0;
    scrub_ctrl_word[SCRUB_CTRL_ENABLE] = scrub_enable_r;
    scrub_ctrl_word[SCRUB_CTRL_INTERVAL+:SCRUB_CTRL_INTERVAL_W] = scrub_interval_r;
    bits_word = '0;
    bits_word[ECC_INJECT_BITS_FIRST+:ECC_INJECT_BITS_FIRST_W] = first_r;
    bits_word[ECC_INJECT_BITS_SECOND+:ECC_INJECT_BITS_SECOND_W] = second_r;
    bits_word[ECC_INJECT_BITS_TWO] = two_r;
  end

  // Merge written bytes into the registers in their read layout
  assign control_word = merge_bytes(scrub_ctrl_word, i_write_data, i_write_strobe);
  assign where_merged = merge_bytes(
      where_word(
          where_engine_r, where_bank_r, where_lane_r, where_memory_r, where_address_r
      ),
      i_write_data,
      i_write_strobe
  );
  assign bits_merged = merge_bytes(bits_word, i_write_data, i_write_strobe);

  // Scrub enable and interval
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_enable_r   <= 1'b0;
      scrub_interval_r <= '0;
    end else if (select_scrub_ctrl) begin
      scrub_enable_r   <= control_word[SCRUB_CTRL_ENABLE];
      scrub_interval_r <= control_word[SCRUB_CTRL_INTERVAL+:SCRUB_CTRL_INTERVAL_W];
    end
  end

  // Injection target and bits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      where_engine_r <= 1'b0;
      where_bank_r <= '0;
      where_lane_r <= '0;
      where_memory_r <= '0;
      where_address_r <= '0;
      first_r <= '0;
      second_r <= '0;
      two_r <= 1'b0;
      first_flip_r <= '0;
      second_flip_r <= '0;
      two_flip_r <= '0;
    end else begin
      if (select_where) begin
        where_engine_r <= where_merged[WHERE_ENGINE];
        where_bank_r <= where_merged[WHERE_BANK];
        where_lane_r <= where_merged[WHERE_LANE+:WHERE_LANE_W];
        where_memory_r <= where_merged[WHERE_MEMORY+:WHERE_MEMORY_W];
        where_address_r <= where_merged[WHERE_ADDRESS+:WHERE_ADDRESS_W];
      end
      if (select_bits) begin
        first_r <= bits_merged[ECC_INJECT_BITS_FIRST+:ECC_INJECT_BITS_FIRST_W];
        second_r <= bits_merged[ECC_INJECT_BITS_SECOND+:ECC_INJECT_BITS_SECOND_W];
        two_r <= bits_merged[ECC_INJECT_BITS_TWO];
        first_flip_r <= {FLIP_COPIES{bits_merged[ECC_INJECT_BITS_FIRST+:ECC_INJECT_BITS_FIRST_W]}};
        second_flip_r <=
            {FLIP_COPIES{bits_merged[ECC_INJECT_BITS_SECOND+:ECC_INJECT_BITS_SECOND_W]}};
        two_flip_r <= {FLIP_COPIES{bits_merged[ECC_INJECT_BITS_TWO]}};
      end
    end
  end

  // Check the request against the lane count, the memory and its word
  // The registers change at least a cycle before a GO can commit, since
  // writes commit at least two cycles apart.
  assign word_width = (where_memory_r == memory_t'(MEMORY_LEAF)) ?
      (BIT_POSITION_W + 1)'(LEAF_WORD_W) : (BIT_POSITION_W + 1)'(NODE_W);
  assign lane_ok = {1'b0, where_lane_r} < (LANE_W + 1)'(NUM_LANES);
  assign address_ok = int'(where_address_r) < memory_words(where_memory_r);
  assign bits_ok = ({1'b0, first_r} < word_width) &&
      (!two_r || (({1'b0, second_r} < word_width) && (second_r != first_r)));
  assign request_ok = lane_ok && address_ok && bits_ok;

  // Flip one or two bits of the stored word, each span decoded from its own copies
  for (genvar i = 0; i < NODE_W; i++) begin : gen_flip
    assign flip[i] = (first_flip_r[i/FLIP_SPAN] == bit_position_t'(i)) ||
        (two_flip_r[i/FLIP_SPAN] && (second_flip_r[i/FLIP_SPAN] == bit_position_t'(i)));
  end

  // Send a GO to the named engine unless one is pending or it fails its checks
  // GO with CANCEL is a cancel only. A cancel goes to both engines, and only
  // the one with the injection pending acts on it.
  assign pending  = (state_r == INJECT_PENDING);
  assign go_taken = go && !pending;

  always_comb begin
    state_nxt = state_r;
    if (pending) begin
      if (|i_inject_done) begin
        state_nxt = INJECT_DONE;
      end else if (|i_inject_aborted) begin
        state_nxt = INJECT_ABORTED;
      end else if (|i_inject_refused) begin
        state_nxt = INJECT_REFUSED;
      end
    end else if (go) begin
      state_nxt = request_ok ? INJECT_PENDING : INJECT_REFUSED;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= INJECT_IDLE;
      inject_start_r <= '0;
      inject_cancel_r <= 1'b0;
      inject_request_r <= '0;
    end else begin
      state_r <= state_nxt;
      inject_start_r <= (go_taken && request_ok) ? (NUM_ENGINES'(1) << where_engine_r) : '0;
      inject_cancel_r <= cancel;
      if (go_taken && request_ok) begin
        inject_request_r.bank <= where_bank_r;
        inject_request_r.lane <= where_lane_r;
        inject_request_r.memory <= where_memory_r;
        inject_request_r.address <= where_address_r;
        inject_request_r.flip <= flip;
      end
    end
  end

  // Select the read value
  always_comb begin
    read_value = '0;
    case (i_read_address)
      OFFSET_SCRUB_CTRL: read_value = scrub_ctrl_word;
      OFFSET_ECC_INJECT_WHERE:
      read_value =
          where_word(where_engine_r, where_bank_r, where_lane_r, where_memory_r, where_address_r);
      OFFSET_ECC_INJECT_BITS: read_value = bits_word;
      OFFSET_ECC_INJECT_STATUS:
      read_value[ECC_INJECT_STATUS_STATE+:ECC_INJECT_STATUS_STATE_W] = state_r;
      default: begin
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          if (i_read_address == OFFSET_SCRUB_POSITION + csr_addr_t'(4 * engine)) begin
            for (int bank = 0; bank < NUM_BANKS; bank++) begin
              read_value[SCRUB_BANK_FIELD*bank+:SCRUB_POSITION_W] = i_scrub_position[engine][bank];
            end
          end
          if (i_read_address == OFFSET_SCRUB_SWEEPS + csr_addr_t'(4 * engine)) begin
            for (int bank = 0; bank < NUM_BANKS; bank++) begin
              read_value[SCRUB_BANK_FIELD*bank+:SCRUB_SWEEPS_W] = i_scrub_sweeps[engine][bank];
            end
          end
        end
      end
    endcase
  end

  // Register the read value, a slice per read enable copy
  for (genvar s = 0; s < NUM_SLICES; s++) begin : gen_read_slice
    always_ff @(posedge i_clk) begin
      if (i_read[s]) begin
        read_data_r[s*SLICE_W+:SLICE_W] <= read_value[s*SLICE_W+:SLICE_W];
      end
    end
  end

  // Outputs
  assign o_read_data = read_data_r;
  assign o_scrub_enable = scrub_enable_r;
  assign o_scrub_interval = scrub_interval_r;
  assign o_inject_start = inject_start_r;
  assign o_inject_request = inject_request_r;
  assign o_inject_cancel = inject_cancel_r;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_ENGINES-1:0] engine_pulses;

  assign engine_pulses = i_inject_done | i_inject_refused | i_inject_aborted;

  flip_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      first_flip_r == {FLIP_COPIES{first_r}} && second_flip_r == {FLIP_COPIES{second_r}} &&
      two_flip_r == {FLIP_COPIES{two_r}})
  else $error("oph_csr_scrub: bit position copies differ from their originals");

  start_onehot_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   $onehot0(o_inject_start))
  else $error("oph_csr_scrub: injection started in both engines");

  // A start leaves with PENDING and a request that passed the checks
  start_pending_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      |o_inject_start |-> state_r == INJECT_PENDING && !o_inject_cancel &&
      {1'b0, o_inject_request.lane} < (LANE_W + 1)'(NUM_LANES) &&
      $countones(
      o_inject_request.flip
  ) inside {1, 2})
  else $error("oph_csr_scrub: start without a pending, checked request");

  // The flip mask stays inside the word of the named memory
  flip_width_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      |o_inject_start && o_inject_request.memory == memory_t'(MEMORY_LEAF) |->
      (o_inject_request.flip >> LEAF_WORD_W) == '0)
  else $error("oph_csr_scrub: leaf injection flips a bit above the leaf word");

  // A GO that fails a check never reaches an engine
  refused_quiet_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && go && !pending && !request_ok |=> o_inject_start == '0 &&
      state_r == INJECT_REFUSED)
  else $error("oph_csr_scrub: refused GO reached an engine");

  // GO while pending changes nothing
  go_pending_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && go && pending && engine_pulses == '0 |=> o_inject_start == '0 &&
      state_r == INJECT_PENDING)
  else $error("oph_csr_scrub: GO taken while an injection is pending");

  // An engine ends an injection only while one is pending, and one way
  engine_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      engine_pulses != '0 |-> pending && $onehot(
      engine_pulses
  ) && $onehot(
      {|i_inject_done, |i_inject_refused, |i_inject_aborted}
  ))
  else $error("oph_csr_scrub: injection result %b without a pending injection", engine_pulses);

  reset_quiet_a :
  assert property (@(posedge i_clk) !i_rst_n |=> o_inject_start == '0 && !o_inject_cancel &&
      !o_scrub_enable)
  else $error("oph_csr_scrub: injection or scrub active after reset");
`endif
`ifdef FORMAL
  flip_copies_p :
  assert property (@(posedge i_clk) !i_rst_n ||
                   (first_flip_r == {FLIP_COPIES{first_r}} &&
                    second_flip_r == {FLIP_COPIES{second_r}} && two_flip_r == {FLIP_COPIES{two_r}}));
`endif

endmodule
