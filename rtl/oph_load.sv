// Model loader

module oph_load
  import oph_pkg::*;
#(
    parameter int NUM_LANES = NUM_LANES_FULL
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_start,
    input  logic                                           i_start_shadow,
    input  logic          [                AXI_ADDR_W-1:0] i_start_addr,
    output logic                                           o_load_request,
    input  logic                                           i_ingest_closed,
    input  logic                                           i_pipe_idle,
    input  bank_t                                          i_active_bank,
    input  logic                                           i_swap_armed,
    input  logic          [                 NUM_BANKS-1:0] i_bank_busy,
    output logic          [                 NUM_BANKS-1:0] o_bank_valid,
    output bank_t                                          o_load_bank,
    output logic                                           o_busy,
    output logic                                           o_done,
    output logic                                           o_error,
    output load_error_e                                    o_error_code,
    output logic          [                          31:0] o_crc,
    output logic          [                          31:0] o_cycles,
    output logic                                           o_start_ignored,
    output logic                                           o_dram_arvalid,
    input  logic                                           i_dram_arready,
    output logic          [                  AXI_ID_W-1:0] o_dram_arid,
    output logic          [                AXI_ADDR_W-1:0] o_dram_araddr,
    output logic          [                           7:0] o_dram_arlen,
    output logic          [                           2:0] o_dram_arsize,
    output logic          [                           1:0] o_dram_arburst,
    input  logic                                           i_dram_rvalid,
    output logic                                           o_dram_rready,
    input  logic          [                  AXI_ID_W-1:0] i_dram_rid,
    input  logic          [                AXI_DATA_W-1:0] i_dram_rdata,
    input  logic          [                           1:0] i_dram_rresp,
    input  logic                                           i_dram_rlast,
    output logic                                           o_load_clear,
    output logic                                           o_load_we,
    output load_section_e                                  o_load_section,
    output logic          [                   LEVEL_W-1:0] o_load_level,
    output model_addr_t                                    o_load_addr,
    output logic          [load_data_width(NUM_LANES)-1:0] o_load_data,
    output logic                                           o_readback_start,
    input  engine_mask_t                                   i_fenced,
    output engine_banks_t                                  o_copy_valid,
    output engine_mask_t                                   o_readback_failed,
    input  logic          [               NUM_ENGINES-1:0] i_readback_done,
    input  logic          [               NUM_ENGINES-1:0] i_readback_mismatch,
    input  logic          [               NUM_ENGINES-1:0] i_readback_ecc_err,
    output logic          [                 NUM_BANKS-1:0] o_load_claim,
    input  logic          [                 NUM_BANKS-1:0] i_scrub_released
);

  // Image geometry
  localparam int NODE_PARTS = node_vector_beats(NUM_LANES);
  localparam int LEAF_PARTS = leaf_vector_beats(NUM_LANES);
  localparam int IMAGE_BEATS = image_beats(NUM_LANES);
  localparam int IMAGE_BURSTS = image_bursts(NUM_LANES);
  localparam int LOAD_DATA_W = load_data_width(NUM_LANES);
  localparam int VECTOR_W = NODE_PARTS * AXI_DATA_W;
  localparam int PART_W = 3;

  // Load data field groups, one lane field each, with their own section selects
  localparam int FIELD_W = IMAGE_NODE_W;
  localparam int FIELD_GROUPS = (LOAD_DATA_W + FIELD_W - 1) / FIELD_W;

  // Vector part slices, each loaded by its own copy of the part enable
  localparam int SLICE_W = 8;
  localparam int PART_SLICES = AXI_DATA_W / SLICE_W;

  // Read master
  localparam int BURST_COUNT_W = $clog2(IMAGE_BURSTS + 1);
  localparam int OUTSTANDING_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int BURST_BEAT_W = $clog2(AXI_BURST_BEATS);
  localparam int BURST_ADDR_W = AXI_ADDR_W - LOAD_ALIGN_BITS;
  localparam logic [7:0] BURST_LEN = 8'(AXI_BURST_BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int CYCLE_W = 32;
  localparam int CRC_W = 32;

  // The proof bench compares the state register with these encodings
  typedef enum logic [2:0] {
    STATE_IDLE        = 3'd0,
    STATE_WAIT_CLOSED = 3'd1,
    STATE_WAIT_IDLE   = 3'd2,
    STATE_FETCH       = 3'd3,
    STATE_READBACK    = 3'd4,
    STATE_WAIT_BANK   = 3'd5
  } state_e;

  typedef enum logic [2:0] {
    PARSE_HEADER,
    PARSE_BIAS,
    PARSE_TAG,
    PARSE_NODE,
    PARSE_LEAF,
    PARSE_TRAILER,
    PARSE_PAD
  } parse_e;

  // Last node address of a level
  function automatic model_addr_t node_last_addr(input logic [LEVEL_W-1:0] level);
    return model_addr_t'((NUM_SLOTS << level) - 1);
  endfunction

  // Control
  state_e                                            state_r;
  state_e                                            state_nxt;
  logic                                              busy_r;
  logic                                              fetch_r;
  logic                                              start_free;
  logic                                              start_accept;
  logic                                              start_refuse;
  logic                                              start_ignore;
  bank_t                                             start_bank;
  logic                                              shadow_r;
  bank_t                                             load_bank_r;
  logic          [    NUM_BANKS-1:0]                 bank_valid_r;
  logic          [    NUM_BANKS-1:0]                 claim_r;
  logic                                              release_armed_r;
  logic                                              released;
  logic                                              drain_done;
  logic                                              bank_wait_done;
  logic                                              fetch_end;
  logic                                              readback_end;
  logic                                              load_end;
  logic                                              load_clear_r;
  logic                                              readback_start_r;
  logic                                              refuse_r;
  load_error_e                                       error_code_r;

  // Load end and the engines in service
  logic                                              end_r;
  logic                                              fetch_failed_r;
  engine_mask_t                                      mismatch_r;
  engine_mask_t                                      ecc_err_r;
  engine_mask_t                                      in_service;
  logic                                              service_mismatch;
  logic                                              service_ecc_err;
  load_error_e                                       end_code;
  logic                                              success;
  logic          [    NUM_BANKS-1:0]                 bank_set;
  logic          [    NUM_BANKS-1:0]                 bank_clear;
  engine_banks_t                                     copy_valid_r;
  engine_banks_t                                     copy_set;
  logic          [        CRC_W-1:0]                 crc_out_r;
  logic          [      CYCLE_W-1:0]                 cycles_out_r;
  logic          [      CYCLE_W-1:0]                 cycles_r;
  logic                                              start_ignored_r;

  // Read address
  logic                                              ar_valid_r;
  logic          [ BURST_ADDR_W-1:0]                 ar_burst_r;
  logic          [ BURST_ADDR_W-1:0]                 next_burst_r;
  logic          [BURST_COUNT_W-1:0]                 requests_r;
  logic          [OUTSTANDING_W-1:0]                 outstanding_r;
  logic          [OUTSTANDING_W-1:0]                 outstanding_nxt;
  logic                                              requests_done;
  logic                                              present_new;
  logic                                              burst_done;

  // Read data intake
  logic                                              beat_valid_r;
  logic          [   AXI_DATA_W-1:0]                 beat_data_r;
  logic          [              1:0]                 beat_resp_r;
  logic                                              beat_last_r;
  logic          [ BURST_BEAT_W-1:0]                 burst_beat_r;

  // Parser
  parse_e                                            parse_r;
  parse_e                                            parse_nxt;
  logic          [       PART_W-1:0]                 part_r;
  logic          [       PART_W-1:0]                 part_nxt;
  model_addr_t                                       index_r;
  model_addr_t                                       index_nxt;
  logic          [      LEVEL_W-1:0]                 level_r;
  logic          [      LEVEL_W-1:0]                 level_nxt;
  logic                                              part_last;
  logic                                              index_last;
  // The reserved header field is ignored by definition
  /* verilator lint_off UNUSEDSIGNAL */
  image_header_t                                     header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                              header_bad;
  logic                                              geometry_bad;
  load_error_e                                       beat_code;
  logic                                              beat_error;
  logic                                              crc_bad;
  logic                                              error_seen_r;
  load_error_e                                       fetch_code_r;
  logic                                              write_now;
  load_section_e                                     write_section;

  // Trailer and CRC
  logic                                              crc_valid;
  logic          [        CRC_W-1:0]                 crc_value;
  logic                                              trailer_seen_r;
  logic          [        CRC_W-1:0]                 trailer_crc_r;
  logic                                              crc_done_r;

  // Vector assembly
  logic          [   NODE_PARTS-1:0][PART_SLICES-1:0] part_load_r;
  logic          [   NODE_PARTS-1:0][AXI_DATA_W-1:0] vector_r;
  logic          [     VECTOR_W-1:0]                 vector_flat;
  logic                                              write_valid_r;
  load_section_e                                     write_section_r;
  logic          [      LEVEL_W-1:0]                 write_level_r;
  model_addr_t                                       write_addr_r;

  // Load bus
  logic          [ FIELD_GROUPS-1:0]                 select_node_r;
  logic          [ FIELD_GROUPS-1:0]                 select_leaf_r;
  logic          [ FIELD_GROUPS-1:0]                 select_word_r;
  logic          [  LOAD_DATA_W-1:0]                 node_field;
  logic          [  LOAD_DATA_W-1:0]                 leaf_field;
  logic          [  LOAD_DATA_W-1:0]                 word_field;
  logic          [  LOAD_DATA_W-1:0]                 load_data_nxt;
  logic                                              load_we_r;
  load_section_e                                     load_section_r;
  logic          [      LEVEL_W-1:0]                 load_level_r;
  model_addr_t                                       load_addr_r;
  logic          [  LOAD_DATA_W-1:0]                 load_data_r;

  // Classify the start
  // An armed swap blocks every start, so ACTIVE_BANK cannot move under a load.
  assign start_free = i_start && !busy_r && !i_swap_armed;
  assign start_accept = start_free && (i_start_addr[LOAD_ALIGN_BITS-1:0] == '0);
  assign start_refuse = start_free && (i_start_addr[LOAD_ALIGN_BITS-1:0] != '0);
  assign start_ignore = i_start && (busy_r || i_swap_armed);
  assign start_bank = i_start_shadow ? !i_active_bank : i_active_bank;

  // Close the ingest for a direct load only
  assign o_load_request = (start_accept && !i_start_shadow) || (busy_r && !shadow_r);
  assign o_busy = start_accept || busy_r;

  // Sequence the load
  // The clear and every write wait for the scrubber to let go of the bank, so
  // that no scrub write-back can land on a word of the new image.
  assign released = release_armed_r && i_scrub_released[load_bank_r];
  assign drain_done = (state_r == STATE_WAIT_IDLE) && i_pipe_idle && released;
  assign bank_wait_done = (state_r == STATE_WAIT_BANK) && !i_bank_busy[load_bank_r] && released;
  assign fetch_end = (state_r == STATE_FETCH) && (outstanding_r == '0)
      && (error_seen_r || (requests_done && crc_done_r));
  assign readback_end = (state_r == STATE_READBACK) && (|i_readback_done);
  assign load_end = (fetch_end && error_seen_r) || readback_end;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      STATE_IDLE: begin
        if (start_accept) begin
          state_nxt = i_start_shadow ? STATE_WAIT_BANK : STATE_WAIT_CLOSED;
        end
      end
      STATE_WAIT_BANK: begin
        if (bank_wait_done) begin
          state_nxt = STATE_FETCH;
        end
      end
      STATE_WAIT_CLOSED: begin
        if (i_ingest_closed) begin
          state_nxt = STATE_WAIT_IDLE;
        end
      end
      STATE_WAIT_IDLE: begin
        if (drain_done) begin
          state_nxt = STATE_FETCH;
        end
      end
      STATE_FETCH: begin
        if (fetch_end) begin
          state_nxt = error_seen_r ? STATE_IDLE : STATE_READBACK;
        end
      end
      STATE_READBACK: begin
        if (readback_end) begin
          state_nxt = STATE_IDLE;
        end
      end
      default: state_nxt = STATE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATE_IDLE;
      busy_r  <= 1'b0;
      fetch_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      busy_r  <= state_nxt != STATE_IDLE;
      fetch_r <= state_nxt == STATE_FETCH;
    end
  end

  // Take the target bank and kind at every start that is not ignored
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r    <= 1'b0;
      load_bank_r <= '0;
    end else if (start_accept || start_refuse) begin
      shadow_r    <= i_start_shadow;
      load_bank_r <= start_bank;
    end
  end

  // Claim the target bank from the cycle after the start to the end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= '0;
    end else if (start_accept) begin
      claim_r <= NUM_BANKS'(1) << start_bank;
    end else if (load_end) begin
      claim_r <= '0;
    end
  end

  // Take a release only once it has been seen low under this claim. A load that
  // starts in the end cycle of a load of the same bank would otherwise take a
  // release that is late to fall after the previous claim.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_accept) begin
      release_armed_r <= 1'b0;
    end else if (busy_r && !i_scrub_released[load_bank_r]) begin
      release_armed_r <= 1'b1;
    end
  end

  // Drive the command pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_clear_r     <= 1'b0;
      readback_start_r <= 1'b0;
      refuse_r         <= 1'b0;
      start_ignored_r  <= 1'b0;
    end else begin
      load_clear_r     <= drain_done || bank_wait_done;
      readback_start_r <= fetch_end && !error_seen_r;
      refuse_r         <= start_refuse;
      start_ignored_r  <= start_ignore;
    end
  end

  // Register the end and each engine's readback result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_r          <= 1'b0;
      fetch_failed_r <= 1'b0;
    end else begin
      end_r          <= load_end;
      fetch_failed_r <= load_end && (state_r == STATE_FETCH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mismatch_r <= '0;
      ecc_err_r  <= '0;
    end else if (load_end || start_refuse) begin
      mismatch_r <= readback_end ? i_readback_mismatch : '0;
      ecc_err_r  <= readback_end ? i_readback_ecc_err : '0;
    end
  end

  // Decide the outcome in the end cycle
  // FENCED of the end cycle itself picks the engines whose readback counts, so
  // the outcome, the end pulses and the valid bits follow i_fenced through
  // logic in that cycle. An ECC error is seen at its word, while a mismatch is
  // only known once the whole signature is in, so the ECC error is reported first.
  assign in_service = ~i_fenced;
  assign service_mismatch = |(mismatch_r & in_service);
  assign service_ecc_err = |(ecc_err_r & in_service);

  always_comb begin
    if (fetch_failed_r) begin
      end_code = fetch_code_r;
    end else if (service_ecc_err) begin
      end_code = LOAD_ERR_ECC;
    end else if (service_mismatch) begin
      end_code = LOAD_ERR_READBACK;
    end else begin
      end_code = LOAD_OK;
    end
  end

  assign success = end_r && !fetch_failed_r && !service_mismatch && !service_ecc_err;

  // Track the valid banks and copies
  // A background load drops its bank at the start, a direct load once the
  // pipeline has drained, and each copy goes with its bank. A start in the end
  // cycle of a load of the same bank wins over the end.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_clear[bank] = (start_accept && i_start_shadow && (start_bank == bank_t'(bank)))
          || (drain_done && (load_bank_r == bank_t'(bank)));
      bank_set[bank] = success && (load_bank_r == bank_t'(bank));
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        copy_set[engine][bank] = bank_set[bank] && !mismatch_r[engine] && !ecc_err_r[engine];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_valid_r <= '0;
      copy_valid_r <= '0;
    end else begin
      bank_valid_r <= (bank_valid_r | bank_set) & ~bank_clear;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        copy_valid_r[engine] <= (copy_valid_r[engine] | copy_set[engine]) & ~bank_clear;
      end
    end
  end

  // Hold the results of the last load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_code_r <= LOAD_OK;
    end else if (start_refuse) begin
      error_code_r <= LOAD_ERR_MISALIGNED;
    end else if (end_r) begin
      error_code_r <= end_code;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_out_r    <= '0;
      cycles_out_r <= '0;
    end else if (start_refuse) begin
      crc_out_r    <= '0;
      cycles_out_r <= CYCLE_W'(1);
    end else if (load_end) begin
      crc_out_r    <= crc_value;
      cycles_out_r <= cycles_r;
    end
  end

  // Count load cycles. The count already includes the cycle in which the end
  // pulse is driven, so it is taken as it stands at the end.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycles_r <= '0;
    end else if (start_accept) begin
      cycles_r <= CYCLE_W'(2);
    end else if (busy_r) begin
      cycles_r <= cycles_r + CYCLE_W'(1);
    end
  end

  // Issue read bursts
  assign requests_done = requests_r == BURST_COUNT_W'(IMAGE_BURSTS);
  assign present_new = fetch_r && !error_seen_r && !beat_error && !requests_done
      && (outstanding_r < OUTSTANDING_W'(AXI_MAX_OUTSTANDING))
      && (!ar_valid_r || i_dram_arready);
  assign burst_done = beat_valid_r && (burst_beat_r == BURST_BEAT_W'(AXI_BURST_BEATS - 1));

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (present_new && !burst_done) begin
      outstanding_nxt = outstanding_r + OUTSTANDING_W'(1);
    end else if (!present_new && burst_done) begin
      outstanding_nxt = outstanding_r - OUTSTANDING_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r    <= 1'b0;
      requests_r    <= '0;
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_nxt;
      if (present_new) begin
        ar_valid_r <= 1'b1;
        requests_r <= requests_r + BURST_COUNT_W'(1);
      end else begin
        if (i_dram_arready) begin
          ar_valid_r <= 1'b0;
        end
        if (start_accept) begin
          requests_r <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_accept) begin
      next_burst_r <= i_start_addr[AXI_ADDR_W-1:LOAD_ALIGN_BITS];
    end else if (present_new) begin
      next_burst_r <= next_burst_r + BURST_ADDR_W'(1);
    end
    if (present_new) begin
      ar_burst_r <= next_burst_r;
    end
  end

  assign o_dram_arvalid = ar_valid_r;
  assign o_dram_arid = '0;
  assign o_dram_araddr = {ar_burst_r, {LOAD_ALIGN_BITS{1'b0}}};
  assign o_dram_arlen = BURST_LEN;
  assign o_dram_arsize = BURST_SIZE;
  assign o_dram_arburst = BURST_INCR;
  assign o_dram_rready = fetch_r;

  // Register the read data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_dram_rvalid && o_dram_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_data_r <= i_dram_rdata;
    beat_resp_r <= i_dram_rresp;
    beat_last_r <= i_dram_rlast;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_accept) begin
      burst_beat_r <= '0;
    end else if (beat_valid_r) begin
      burst_beat_r <= burst_beat_r + BURST_BEAT_W'(1);
    end
  end

  // Check the header
  assign header = image_header_t'(beat_data_r);
  assign header_bad = (header.magic != IMAGE_MAGIC) || (header.version != IMAGE_VERSION);
  assign geometry_bad = (header.lanes != 8'(NUM_LANES)) || (header.slots != 8'(NUM_SLOTS))
      || (header.depth != 8'(DEPTH)) || (header.classes != 8'(NUM_CLASSES))
      || (header.regions != 8'(NUM_REGIONS)) || (header.beats != 32'(IMAGE_BEATS));

  // Classify beat errors, a read error first
  always_comb begin
    beat_code = LOAD_OK;
    if (beat_valid_r) begin
      if (beat_resp_r != RESP_OKAY) begin
        beat_code = LOAD_ERR_READ;
      end else if ((parse_r == PARSE_HEADER) && header_bad) begin
        beat_code = LOAD_ERR_HEADER;
      end else if ((parse_r == PARSE_HEADER) && geometry_bad) begin
        beat_code = LOAD_ERR_GEOMETRY;
      end
    end
  end

  assign beat_error = beat_code != LOAD_OK;

  // The trailer is compared a cycle after it arrives, when the CRC pipeline
  // holds every earlier beat. Any beat in the parser then comes after it.
  assign crc_bad = trailer_seen_r && (crc_value != trailer_crc_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_accept) begin
      error_seen_r <= 1'b0;
    end else if (crc_bad || beat_error) begin
      error_seen_r <= 1'b1;
    end
  end

  // Keep the first fetch error of the image
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_code_r <= LOAD_OK;
    end else if (start_accept) begin
      fetch_code_r <= LOAD_OK;
    end else if (!error_seen_r && crc_bad) begin
      fetch_code_r <= LOAD_ERR_CRC;
    end else if (!error_seen_r && beat_error) begin
      fetch_code_r <= beat_code;
    end
  end

  // Walk the image sections
  always_comb begin
    part_last  = 1'b1;
    index_last = 1'b1;
    case (parse_r)
      PARSE_BIAS: index_last = index_r == model_addr_t'(BIAS_BEATS - 1);
      PARSE_TAG: index_last = index_r == model_addr_t'(NUM_LANES - 1);
      PARSE_NODE: begin
        part_last  = part_r == PART_W'(NODE_PARTS - 1);
        index_last = index_r == node_last_addr(level_r);
      end
      PARSE_LEAF: begin
        part_last  = part_r == PART_W'(LEAF_PARTS - 1);
        index_last = index_r == model_addr_t'(LEAF_WORDS - 1);
      end
      default: ;
    endcase
  end

  always_comb begin
    parse_nxt = parse_r;
    part_nxt  = part_r;
    index_nxt = index_r;
    level_nxt = level_r;
    if (beat_valid_r) begin
      if (!part_last) begin
        part_nxt = part_r + PART_W'(1);
      end else begin
        part_nxt  = '0;
        index_nxt = index_last ? '0 : index_r + model_addr_t'(1);
        case (parse_r)
          PARSE_HEADER: parse_nxt = PARSE_BIAS;
          PARSE_BIAS: begin
            if (index_last) begin
              parse_nxt = PARSE_TAG;
            end
          end
          PARSE_TAG: begin
            if (index_last) begin
              parse_nxt = PARSE_NODE;
            end
          end
          PARSE_NODE: begin
            if (index_last) begin
              if (level_r == LEVEL_W'(DEPTH - 1)) begin
                parse_nxt = PARSE_LEAF;
                level_nxt = '0;
              end else begin
                level_nxt = level_r + LEVEL_W'(1);
              end
            end
          end
          PARSE_LEAF: begin
            if (index_last) begin
              parse_nxt = PARSE_TRAILER;
            end
          end
          PARSE_TRAILER: parse_nxt = PARSE_PAD;
          default: parse_nxt = PARSE_PAD;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_accept) begin
      parse_r <= PARSE_HEADER;
      part_r  <= '0;
      index_r <= '0;
      level_r <= '0;
    end else begin
      parse_r <= parse_nxt;
      part_r  <= part_nxt;
      index_r <= index_nxt;
      level_r <= level_nxt;
    end
  end

  // Write a section beat or a finished vector, never after an error
  always_comb begin
    case (parse_r)
      PARSE_BIAS: write_section = SECTION_BIAS;
      PARSE_TAG: write_section = SECTION_TAG;
      PARSE_NODE: write_section = SECTION_NODE;
      default: write_section = SECTION_LEAF;
    endcase
  end

  assign write_now = beat_valid_r && part_last && !error_seen_r && !beat_error
      && (parse_r inside {PARSE_BIAS, PARSE_TAG, PARSE_NODE, PARSE_LEAF});

  // Compute the CRC over every beat before the trailer
  assign crc_valid = beat_valid_r && (parse_r inside {PARSE_HEADER, PARSE_BIAS, PARSE_TAG,
                                                      PARSE_NODE, PARSE_LEAF});

  oph_crc32 u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(start_accept),
      .i_valid(crc_valid),
      .i_data (beat_data_r),
      .o_crc  (crc_value)
  );

  // Capture the trailer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start_accept) begin
      trailer_seen_r <= 1'b0;
      crc_done_r     <= 1'b0;
    end else begin
      trailer_seen_r <= beat_valid_r && (parse_r == PARSE_TRAILER);
      if (trailer_seen_r) begin
        crc_done_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid_r && (parse_r == PARSE_TRAILER)) begin
      trailer_crc_r <= beat_data_r[CRC_W-1:0];
    end
  end

  // Assemble vectors
  // The part enables are decoded a cycle early from the beat and part that the intake and
  // the parser take next, so each slice of a part has a registered enable of its own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_load_r <= '0;
    end else begin
      for (int part = 0; part < NODE_PARTS; part++) begin
        part_load_r[part] <= {PART_SLICES{i_dram_rvalid && o_dram_rready && !start_accept
                                          && (part_nxt == PART_W'(part))}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < NODE_PARTS; part++) begin
      for (int slice = 0; slice < PART_SLICES; slice++) begin
        if (part_load_r[part][slice]) begin
          vector_r[part][slice*SLICE_W+:SLICE_W] <= beat_data_r[slice*SLICE_W+:SLICE_W];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= write_now;
    end
  end

  always_ff @(posedge i_clk) begin
    write_section_r <= write_section;
    write_level_r   <= level_r;
    write_addr_r    <= index_r;
  end

  // Decode the section for every field group
  // Each group takes its own copy of the decoded section, so a select register drives no
  // more than one lane field.
  always_ff @(posedge i_clk) begin
    select_node_r <= {FIELD_GROUPS{write_section == SECTION_NODE}};
    select_leaf_r <= {FIELD_GROUPS{write_section == SECTION_LEAF}};
    select_word_r <= {FIELD_GROUPS{write_section inside {SECTION_BIAS, SECTION_TAG}}};
  end

  // Place each lane's data at the start of its 24-bit field, upper bits zero
  assign vector_flat = vector_r;

  always_comb begin
    node_field = '0;
    leaf_field = '0;
    word_field = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      node_field[lane*IMAGE_NODE_W+:NODE_DATA_W] = vector_flat[lane*IMAGE_NODE_W+:NODE_DATA_W];
      leaf_field[lane*IMAGE_NODE_W+:LEAF_W] = vector_flat[lane*LEAF_W+:LEAF_W];
    end
    word_field[AXI_DATA_W-1:0] = vector_r[0];
  end

  for (genvar g = 0; g < FIELD_GROUPS; g++) begin : gen_field_group
    localparam int LSB = g * FIELD_W;
    localparam int WIDTH = (LOAD_DATA_W - LSB < FIELD_W) ? LOAD_DATA_W - LSB : FIELD_W;

    assign load_data_nxt[LSB+:WIDTH] =
        ({WIDTH{select_node_r[g]}} & node_field[LSB+:WIDTH])
        | ({WIDTH{select_leaf_r[g]}} & leaf_field[LSB+:WIDTH])
        | ({WIDTH{select_word_r[g]}} & word_field[LSB+:WIDTH]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_we_r <= 1'b0;
    end else begin
      load_we_r <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    load_section_r <= write_section_r;
    load_level_r   <= write_level_r;
    load_addr_r    <= write_addr_r;
    load_data_r    <= load_data_nxt;
  end

  // Drive the outputs
  assign o_bank_valid = bank_valid_r | bank_set;
  assign o_load_bank = load_bank_r;
  assign o_done = success;
  assign o_error = (end_r && !success) || refuse_r;
  assign o_error_code = end_r ? end_code : error_code_r;
  assign o_readback_failed = mismatch_r | ecc_err_r;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_copy_valid
    assign o_copy_valid[engine] = copy_valid_r[engine] | copy_set[engine];
  end

  assign o_crc = crc_out_r;
  assign o_cycles = cycles_out_r;
  assign o_start_ignored = start_ignored_r;
  assign o_load_clear = load_clear_r;
  assign o_load_we = load_we_r;
  assign o_load_section = load_section_r;
  assign o_load_level = load_level_r;
  assign o_load_addr = load_addr_r;
  assign o_load_data = load_data_r;
  assign o_readback_start = readback_start_r;
  assign o_load_claim = claim_r;

`ifndef SYNTHESIS
  // Read master
  outstanding_limit_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    outstanding_r <= OUTSTANDING_W'(AXI_MAX_OUTSTANDING));
  outstanding_underflow_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_done |-> outstanding_r != '0);
  no_request_after_error_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_seen_r |-> !present_new);
  request_count_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    requests_r <= BURST_COUNT_W'(IMAGE_BURSTS));
  ar_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_dram_arvalid && !i_dram_arready |=> o_dram_arvalid && $stable(
      o_dram_araddr
  ));
  rready_outstanding_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (outstanding_r != '0) |-> o_dram_rready);
  beat_expected_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_valid_r |-> outstanding_r != '0);
  rlast_position_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_valid_r |-> beat_last_r == (burst_beat_r == BURST_BEAT_W'(AXI_BURST_BEATS - 1)));
  rid_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dram_rvalid && o_dram_rready |-> i_dram_rid == '0);

  // Load bus
  write_after_drain_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_we |-> fetch_r);
  readback_after_writes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_readback_start |-> !o_load_we && !write_valid_r);
  no_write_in_readback_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == STATE_READBACK |-> !o_load_we);
  readback_together_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == STATE_READBACK) && (|i_readback_done) |-> &i_readback_done);

  // Banks and starts
  armed_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_armed |-> !start_accept);
  load_bank_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && busy_r |=> $stable(
      o_load_bank
  ));
  background_open_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r && shadow_r |-> !o_load_request);
  written_bank_invalid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {STATE_WAIT_BANK, STATE_FETCH, STATE_READBACK} |-> !bank_valid_r[load_bank_r]);
  write_bank_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r && shadow_r && (o_load_clear || o_load_we || o_readback_start) |->
      !i_bank_busy[load_bank_r]);

  // Scrubber hand-over
  claim_matches_load_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_claim == (busy_r ? NUM_BANKS'(1) << load_bank_r : '0));
  write_after_release_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_clear || o_load_we || o_readback_start |->
      o_load_claim[load_bank_r] && i_scrub_released[load_bank_r]);
  release_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && released && busy_r |=> !busy_r || i_scrub_released[load_bank_r]);

  // The load bank settles at least two cycles before each command and holds through it
  load_bank_settled_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_clear || o_load_we || o_readback_start |->
      o_load_bank == $past(o_load_bank) && o_load_bank == $past(o_load_bank, 2));
  select_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    select_node_r == {FIELD_GROUPS{write_section_r == SECTION_NODE}}
      && select_leaf_r == {FIELD_GROUPS{write_section_r == SECTION_LEAF}}
      && select_word_r == {FIELD_GROUPS{write_section_r inside {SECTION_BIAS, SECTION_TAG}}});
  clear_before_fetch_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(fetch_r) |-> o_load_clear);

  for (genvar part = 0; part < NODE_PARTS; part++) begin : gen_part_check
    part_load_copies_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      part_load_r[part] == {PART_SLICES{beat_valid_r && (part_r == PART_W'(part))}});
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank_check
    bank_raised_at_end_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        o_bank_valid[bank]
    ) |-> o_done && (o_load_bank == bank_t'(bank)));
  end

  // Copies
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : gen_copy_check
    copy_in_bank_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_copy_valid[engine] & ~o_bank_valid) == '0);
    copy_under_load_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {STATE_WAIT_BANK, STATE_FETCH, STATE_READBACK} |->
        !o_copy_valid[engine][load_bank_r]);
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : gen_bank
      copy_raised_clean_a :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $rose(o_copy_valid[engine][bank]) |->
          o_done && !o_readback_failed[engine] && (o_load_bank == bank_t'(bank)));
    end
  end

  service_clean_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done |-> (o_readback_failed & ~i_fenced) == '0);
  readback_failed_held_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !(o_done || o_error) |=> o_done || o_error || $stable(o_readback_failed));
  readback_failed_without_readback_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    end_r && fetch_failed_r || refuse_r |-> o_readback_failed == '0);

  // Load end
  one_end_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_error));
  end_of_load_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done || o_error |-> $past(
      busy_r || start_refuse
  ));
  end_idle_bus_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done || o_error |-> !o_dram_arvalid && (outstanding_r == '0));
  busy_ends_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && busy_r && (state_nxt == STATE_IDLE) |=> o_done || o_error);
`endif

endmodule
