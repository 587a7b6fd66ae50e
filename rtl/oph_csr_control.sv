// Control, load and swap registers

module oph_csr_control
  import oph_pkg::*;
  import oph_csr_pkg::*;
#(
  parameter int NUM_LANES = NUM_LANES_FULL
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_write,
  input  csr_addr_t                      i_write_address,
  input  csr_data_t                      i_write_data,
  input  csr_strb_t                      i_write_strobe,
  input  csr_strb_t                      i_merge_strobe,
  input  csr_slices_t                    i_read,
  input  csr_addr_t                      i_read_address,
  output csr_data_t                      o_read_data,
  output logic                           o_hold,
  output logic                           o_load_start,
  output logic                           o_load_shadow,
  output logic          [AXI_ADDR_W-1:0] o_load_addr,
  output logic                           o_swap_seq_write,
  output seq_t                           o_swap_seq_data,
  output logic                           o_swap_arm,
  output logic                           o_swap_cancel,
  output logic                           o_swap_refused,
  input  logic          [ NUM_BANKS-1:0] i_bank_valid,
  input  bank_t                          i_active_bank,
  input  bank_t                          i_load_bank,
  input  logic                           i_swap_armed,
  input  seq_t                           i_swap_seq,
  input  seq_t                           i_next_seq,
  input  logic                           i_swap_done,
  input  seq_t                           i_swap_done_seq,
  input  logic                           i_swap_refused,
  input  logic                           i_load_busy,
  input  logic                           i_ingest_closed,
  input  logic                           i_load_done,
  input  logic                           i_load_error,
  input  load_error_e                    i_load_error_code,
  input  logic          [          31:0] i_load_crc,
  input  logic          [          31:0] i_load_cycles,
  input  logic                           i_load_start_ignored,
  input  engine_mask_t                   i_readback_failed,
  output logic                           o_fence_write,
  output engine_mask_t                   o_fence_value,
  output logic                           o_fence_auto,
  input  engine_mask_t                   i_fenced,
  input  engine_mask_t                   i_engine_busy,
  input  logic                           i_fence_refused,
  input  logic                           i_fence_auto_done,
  input  logic                           i_fence_auto_engine,
  input  engine_banks_t                  i_copy_valid,
  input  engine_banks_t                  i_engine_bank_ue
);

  // Cycles from the BVALID of a SWAP_CTRL write with both bits to its refusal
  // pulse, the same as for a refusal by the ingest
  localparam int SWAP_REFUSE_DELAY = 3;

  // Write selects
  csr_data_t write_bits;
  logic select_ctrl;
  logic select_addr_lo;
  logic select_addr_hi;
  logic select_load_ctrl;
  logic select_load_status;
  logic select_swap_seq;
  logic select_swap_ctrl;
  logic select_swap_status;
  logic select_fence_ctrl;
  logic select_fence_status;

  // Control and load registers
  logic hold_r;
  logic load_start_r;
  logic load_shadow_r;
  logic [1:0] load_both_r;
  csr_data_t load_addr_lo_r;
  logic [ADDR_HI_W-1:0] load_addr_hi_r;
  logic load_done_r;
  logic load_error_r;
  load_error_e load_code_r;
  logic [31:0] load_crc_r;
  logic [31:0] load_cycles_r;
  logic start_ignored_r;
  logic start_ignored_clear;
  engine_mask_t rb_fail_r;

  // Swap requests and status
  logic swap_seq_write_r;
  logic swap_arm_r;
  logic swap_cancel_r;
  logic [SWAP_REFUSE_DELAY-1:0] swap_both_r;
  logic swap_refused;
  bank_t active_bank_r;
  logic swap_armed_r;
  logic swap_done_r;
  logic swap_refused_r;
  seq_t swap_last_seq_r;
  logic swap_done_clear;
  logic swap_refused_clear;

  // Fence requests and status
  logic fence_request;
  logic fence_write_r;
  engine_mask_t fence_value_r;
  logic fence_auto_r;
  logic fence_refused_r;
  logic auto_fenced_r;
  logic auto_engine_r;
  logic fence_refused_clear;
  logic auto_fenced_clear;

  // Read
  csr_data_t read_value;
  csr_data_t read_data_r;

  // Decode the write address
  assign write_bits = i_write_data & strobe_mask(i_write_strobe);
  assign select_ctrl = i_write && (i_write_address == OFFSET_CTRL);
  assign select_addr_lo = i_write && (i_write_address == OFFSET_LOAD_ADDR_LO);
  assign select_addr_hi = i_write && (i_write_address == OFFSET_LOAD_ADDR_HI);
  assign select_load_ctrl = i_write && (i_write_address == OFFSET_LOAD_CTRL);
  assign select_load_status = i_write && (i_write_address == OFFSET_LOAD_STATUS);
  assign select_swap_seq = i_write && (i_write_address == OFFSET_SWAP_SEQ);
  assign select_swap_ctrl = i_write && (i_write_address == OFFSET_SWAP_CTRL);
  assign select_swap_status = i_write && (i_write_address == OFFSET_SWAP_STATUS);
  assign select_fence_ctrl = i_write && (i_write_address == OFFSET_FENCE_CTRL);
  assign select_fence_status = i_write && (i_write_address == OFFSET_FENCE_STATUS);

  // Control, load start and load address
  // A LOAD_CTRL write with both START and SHADOW starts nothing. It sets
  // START_IGNORED in the same cycle as a start that the loader ignores.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      load_start_r <= 1'b0;
      load_shadow_r <= 1'b0;
      load_both_r <= '0;
      load_addr_lo_r <= '0;
      load_addr_hi_r <= '0;
    end else begin
      if (select_ctrl && i_write_strobe[field_byte(CTRL_HOLD)]) begin
        hold_r <= i_write_data[CTRL_HOLD];
      end
      load_start_r <= select_load_ctrl &&
          (write_bits[LOAD_CTRL_START] != write_bits[LOAD_CTRL_SHADOW]);
      load_shadow_r <= select_load_ctrl && !write_bits[LOAD_CTRL_START] &&
          write_bits[LOAD_CTRL_SHADOW];
      load_both_r <= {
        load_both_r[0],
        select_load_ctrl && write_bits[LOAD_CTRL_START] && write_bits[LOAD_CTRL_SHADOW]
      };
      if (select_addr_lo) begin
        load_addr_lo_r <= merge_bytes(load_addr_lo_r, i_write_data, i_merge_strobe);
      end
      if (select_addr_hi && i_write_strobe[field_byte(LOAD_ADDR_HI_ADDRESS)]) begin
        load_addr_hi_r <= i_write_data[LOAD_ADDR_HI_ADDRESS+:LOAD_ADDR_HI_ADDRESS_W];
      end
    end
  end

  // Capture the end of each load
  assign start_ignored_clear = select_load_status && write_bits[LOAD_STATUS_START_IGNORED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_done_r <= 1'b0;
      load_error_r <= 1'b0;
      load_code_r <= LOAD_OK;
      load_crc_r <= '0;
      load_cycles_r <= '0;
      start_ignored_r <= 1'b0;
      rb_fail_r <= '0;
    end else begin
      if (i_load_done || i_load_error) begin
        load_done_r <= i_load_done;
        load_error_r <= i_load_error;
        load_code_r <= i_load_error_code;
        load_crc_r <= i_load_crc;
        load_cycles_r <= i_load_cycles;
        rb_fail_r <= i_readback_failed;
      end
      start_ignored_r <= i_load_start_ignored || load_both_r[1] ||
          (start_ignored_r && !start_ignored_clear);
    end
  end

  // Pass swap requests to the ingest in the cycle their BVALID rises
  // SWAP_SEQ bytes without a strobe keep the ingest's current value. The
  // write data stays in its buffer through that cycle, as a new write can
  // only be taken once BVALID is high.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      swap_seq_write_r <= 1'b0;
      swap_arm_r <= 1'b0;
      swap_cancel_r <= 1'b0;
      swap_both_r <= '0;
    end else begin
      swap_seq_write_r <= select_swap_seq && (i_write_strobe != '0);
      swap_arm_r <= select_swap_ctrl && write_bits[SWAP_CTRL_ARM] && !write_bits[SWAP_CTRL_CANCEL];
      swap_cancel_r <= select_swap_ctrl && !write_bits[SWAP_CTRL_ARM] &&
          write_bits[SWAP_CTRL_CANCEL];
      swap_both_r <= {
        swap_both_r[SWAP_REFUSE_DELAY-2:0],
        select_swap_ctrl && write_bits[SWAP_CTRL_ARM] && write_bits[SWAP_CTRL_CANCEL]
      };
    end
  end

  assign o_swap_seq_data = merge_bytes(i_swap_seq, i_write_data, i_write_strobe);

  // Show the swap state
  // ACTIVE_BANK and ARMED are taken a cycle late, so that they show a swap
  // in the same cycle as DONE, SWAP_LAST_SEQ and the SWAP_DONE cause. The
  // ingest holds the sequence number of the last swap from the edge that
  // raises its swap flag, and SWAP_LAST_SEQ copies it in every cycle.
  assign swap_refused = i_swap_refused || swap_both_r[SWAP_REFUSE_DELAY-1];
  assign swap_done_clear = select_swap_status && write_bits[SWAP_STATUS_DONE];
  assign swap_refused_clear = select_swap_status && write_bits[SWAP_STATUS_REFUSED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_bank_r <= '0;
      swap_armed_r <= 1'b0;
      swap_done_r <= 1'b0;
      swap_refused_r <= 1'b0;
      swap_last_seq_r <= '0;
    end else begin
      active_bank_r <= i_active_bank;
      swap_armed_r <= i_swap_armed;
      swap_done_r <= i_swap_done || (swap_done_r && !swap_done_clear);
      swap_refused_r <= swap_refused || (swap_refused_r && !swap_refused_clear);
      swap_last_seq_r <= i_swap_done_seq;
    end
  end

  // Pass fence requests to the ingest in the cycle their BVALID rises, as the swap requests
  // Only the byte of FENCE carries a request. AUTO in the next byte is a register of its own.
  assign fence_request = select_fence_ctrl && i_write_strobe[field_byte(FENCE_CTRL_FENCE)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_write_r <= 1'b0;
      fence_value_r <= '0;
      fence_auto_r  <= 1'b0;
    end else begin
      fence_write_r <= fence_request;
      if (fence_request) begin
        fence_value_r <= i_write_data[FENCE_CTRL_FENCE+:FENCE_CTRL_FENCE_W];
      end
      if (select_fence_ctrl && i_write_strobe[field_byte(FENCE_CTRL_AUTO)]) begin
        fence_auto_r <= i_write_data[FENCE_CTRL_AUTO];
      end
    end
  end

  // Keep the fence outcomes, a set wins over a clear
  assign fence_refused_clear = select_fence_status && write_bits[FENCE_STATUS_REFUSED];
  assign auto_fenced_clear   = select_fence_status && write_bits[FENCE_STATUS_AUTO_FENCED];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fence_refused_r <= 1'b0;
      auto_fenced_r   <= 1'b0;
      auto_engine_r   <= 1'b0;
    end else begin
      fence_refused_r <= i_fence_refused || (fence_refused_r && !fence_refused_clear);
      auto_fenced_r   <= i_fence_auto_done || (auto_fenced_r && !auto_fenced_clear);
      if (i_fence_auto_done) begin
        auto_engine_r <= i_fence_auto_engine;
      end
    end
  end

  // Select the read value
  always_comb begin
    read_value = '0;
    case (i_read_address)
      OFFSET_ID: read_value = IMAGE_MAGIC;
      OFFSET_VERSION: read_value = VERSION_VALUE;
      OFFSET_GEOMETRY: begin
        read_value[GEOMETRY_LANES+:GEOMETRY_LANES_W] = GEOMETRY_LANES_W'(NUM_LANES);
        read_value[GEOMETRY_SLOTS+:GEOMETRY_SLOTS_W] = GEOMETRY_SLOTS_W'(NUM_SLOTS);
        read_value[GEOMETRY_DEPTH+:GEOMETRY_DEPTH_W] = GEOMETRY_DEPTH_W'(DEPTH);
        read_value[GEOMETRY_CLASSES+:GEOMETRY_CLASSES_W] = GEOMETRY_CLASSES_W'(NUM_CLASSES);
        read_value[GEOMETRY_REGIONS+:GEOMETRY_REGIONS_W] = GEOMETRY_REGIONS_W'(NUM_REGIONS);
      end
      OFFSET_LATENCY: read_value[LATENCY_L+:LATENCY_L_W] = LATENCY_L_W'(LATENCY);
      OFFSET_CTRL: read_value[CTRL_HOLD] = hold_r;
      OFFSET_STATUS: begin
        read_value[STATUS_MODEL_VALID] = i_bank_valid[active_bank_r];
        read_value[STATUS_LOAD_BUSY] = i_load_busy;
        read_value[STATUS_INGEST_CLOSED] = i_ingest_closed;
        read_value[STATUS_ACTIVE_BANK] = active_bank_r;
        read_value[STATUS_BANK_VALID+:STATUS_BANK_VALID_W] = i_bank_valid;
      end
      OFFSET_LOAD_ADDR_LO: read_value = load_addr_lo_r;
      OFFSET_LOAD_ADDR_HI:
      read_value[LOAD_ADDR_HI_ADDRESS+:LOAD_ADDR_HI_ADDRESS_W] = load_addr_hi_r;
      OFFSET_LOAD_STATUS: begin
        read_value[LOAD_STATUS_ERR_CODE+:LOAD_STATUS_ERR_CODE_W] = load_code_r;
        read_value[LOAD_STATUS_DONE] = load_done_r;
        read_value[LOAD_STATUS_ERROR] = load_error_r;
        read_value[LOAD_STATUS_BANK] = i_load_bank;
        read_value[LOAD_STATUS_START_IGNORED] = start_ignored_r;
        read_value[LOAD_STATUS_RB_FAIL+:LOAD_STATUS_RB_FAIL_W] = rb_fail_r;
      end
      OFFSET_LOAD_CRC: read_value = load_crc_r;
      OFFSET_LOAD_CYCLES: read_value = load_cycles_r;
      OFFSET_NEXT_SEQ: read_value = i_next_seq;
      OFFSET_SWAP_SEQ: read_value = i_swap_seq;
      OFFSET_SWAP_STATUS: begin
        read_value[SWAP_STATUS_ARMED] = swap_armed_r;
        read_value[SWAP_STATUS_DONE] = swap_done_r;
        read_value[SWAP_STATUS_REFUSED] = swap_refused_r;
      end
      OFFSET_SWAP_LAST_SEQ: read_value = swap_last_seq_r;
      OFFSET_FENCE_CTRL: begin
        read_value[FENCE_CTRL_FENCE+:FENCE_CTRL_FENCE_W] = i_fenced;
        read_value[FENCE_CTRL_AUTO] = fence_auto_r;
      end
      OFFSET_FENCE_STATUS: begin
        read_value[FENCE_STATUS_FENCED+:FENCE_STATUS_FENCED_W] = i_fenced;
        read_value[FENCE_STATUS_BUSY+:FENCE_STATUS_BUSY_W] = i_engine_busy;
        read_value[FENCE_STATUS_HALF_RATE] = |i_fenced;
        read_value[FENCE_STATUS_REFUSED] = fence_refused_r;
        read_value[FENCE_STATUS_AUTO_FENCED] = auto_fenced_r;
        read_value[FENCE_STATUS_AUTO_ENGINE] = auto_engine_r;
      end
      OFFSET_COPY_STATUS: begin
        read_value[COPY_STATUS_COPY_VALID+:COPY_STATUS_COPY_VALID_W] = i_copy_valid;
        read_value[COPY_STATUS_BANK_UE+:COPY_STATUS_BANK_UE_W] = i_engine_bank_ue;
      end
      default: read_value = '0;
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
  assign o_hold = hold_r;
  assign o_load_start = load_start_r;
  assign o_load_shadow = load_shadow_r;
  assign o_load_addr = {load_addr_hi_r, load_addr_lo_r};
  assign o_swap_seq_write = swap_seq_write_r;
  assign o_swap_arm = swap_arm_r;
  assign o_swap_cancel = swap_cancel_r;
  assign o_swap_refused = swap_refused;
  assign o_fence_write = fence_write_r;
  assign o_fence_value = fence_value_r;
  assign o_fence_auto = fence_auto_r;

  // Assertions
`ifndef SYNTHESIS
  logic [4:0] commands;

  assign commands = {o_load_start, o_swap_seq_write, o_swap_arm, o_swap_cancel, o_fence_write};

  // Requests leave one at a time, in the cycle after their write
  command_after_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) $past(
      i_rst_n
  ) && commands != '0 |-> $onehot(
      commands
  ) && $past(
      i_write
  ))
  else $error("oph_csr_control: request %b without its write", commands);

  shadow_with_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   o_load_shadow |-> o_load_start)
  else $error("oph_csr_control: shadow flag without a load start");

  load_end_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   !(i_load_done && i_load_error))
  else $error("oph_csr_control: load done and error together");

  // A fence request carries the FENCE field of its write
  fence_value_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && fence_request |=> o_fence_write && o_fence_value == $past(
      i_write_data[FENCE_CTRL_FENCE+:FENCE_CTRL_FENCE_W]
  ))
  else $error("oph_csr_control: fence request lost its FENCE field");

  // The fence outcomes stay until cleared, and a new one in the cycle of the clear stays
  fence_sticky_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && (i_fence_refused || (fence_refused_r && !fence_refused_clear)) |=>
      fence_refused_r)
  else $error("oph_csr_control: REFUSED lost");

  auto_sticky_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && (i_fence_auto_done || (auto_fenced_r && !auto_fenced_clear)) |=> auto_fenced_r)
  else $error("oph_csr_control: AUTO_FENCED lost");

  reset_quiet_a :
  assert property (@(posedge i_clk) !i_rst_n |=> commands == '0 && !o_fence_auto)
  else $error("oph_csr_control: request after reset");
`endif

endmodule
