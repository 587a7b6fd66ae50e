// Trigger limit registers

module oph_csr_limit
  import oph_pkg::*;
  import oph_csr_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_write,
  input  csr_addr_t                       i_write_address,
  input  csr_data_t                       i_write_data,
  input  csr_strb_t                       i_write_strobe,
  input  csr_slices_t                     i_read,
  input  csr_addr_t                       i_read_address,
  output csr_data_t                       o_read_data,
  output bucket_mask_t                    o_enable,
  output limit_period_t [NUM_BUCKETS-1:0] o_period,
  output bucket_mask_t                    o_period_write,
  output limit_burst_t  [NUM_BUCKETS-1:0] o_burst,
  input  limit_burst_t  [NUM_BUCKETS-1:0] i_level
);

  // Arrays of the block, a word per bucket, each aligned to its size
  localparam int ARRAY_LSB = WORD_LSB + BUCKET_W;
  localparam int ARRAY_W = BLOCK_LSB - ARRAY_LSB;

  typedef logic [ARRAY_W-1:0] array_t;

  localparam array_t ARRAY_CTRL = OFFSET_LIMIT_CTRL[ARRAY_LSB+:ARRAY_W];
  localparam array_t ARRAY_PERIOD = OFFSET_LIMIT_PERIOD[ARRAY_LSB+:ARRAY_W];
  localparam array_t ARRAY_BURST = OFFSET_LIMIT_BURST[ARRAY_LSB+:ARRAY_W];
  localparam array_t ARRAY_LEVEL = OFFSET_LIMIT_LEVEL[ARRAY_LSB+:ARRAY_W];

  // Write selects
  logic select_ctrl;
  bucket_mask_t select_period;
  bucket_mask_t select_burst;

  // Registers
  bucket_mask_t enable_r;
  limit_period_t [NUM_BUCKETS-1:0] period_r;
  bucket_mask_t period_write_r;
  limit_burst_t [NUM_BUCKETS-1:0] burst_r;

  // Read
  logic read_in_block;
  array_t read_array;
  logic [BUCKET_W-1:0] read_bucket;
  logic read_ctrl;
  csr_data_t read_value;
  csr_data_t read_data_r;

  // Decode the write address
  assign select_ctrl = i_write && (i_write_address == OFFSET_LIMIT_CTRL);

  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : gen_bucket_select
    assign select_period[b] =
        i_write && (i_write_address == OFFSET_LIMIT_PERIOD + csr_addr_t'(4 * b));
    assign select_burst[b] =
        i_write && (i_write_address == OFFSET_LIMIT_BURST + csr_addr_t'(4 * b));
  end

  // Write the registers, each byte under its own strobe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      period_r <= '0;
      burst_r  <= '0;
    end else begin
      if (select_ctrl && i_write_strobe[field_byte(LIMIT_CTRL_ENABLE)]) begin
        enable_r <= i_write_data[LIMIT_CTRL_ENABLE+:LIMIT_CTRL_ENABLE_W];
      end
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        for (int i = 0; i < LIMIT_PERIOD_VALUE_W; i++) begin
          if (select_period[b] && i_write_strobe[field_byte(LIMIT_PERIOD_VALUE+i)]) begin
            period_r[b][i] <= i_write_data[LIMIT_PERIOD_VALUE+i];
          end
        end
        for (int i = 0; i < LIMIT_BURST_VALUE_W; i++) begin
          if (select_burst[b] && i_write_strobe[field_byte(LIMIT_BURST_VALUE+i)]) begin
            burst_r[b][i] <= i_write_data[LIMIT_BURST_VALUE+i];
          end
        end
      end
    end
  end

  // Report each period write with a byte strobe to the limiter, in the cycle its BVALID rises
  // A write of the same value is reported too, because the limiter restarts the count on it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_write_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        period_write_r[b] <= select_period[b] && (i_write_strobe != '0);
      end
    end
  end

  // Select the read value
  assign read_in_block = i_read_address[BLOCK_LSB+:BLOCK_W] == BLOCK_LIMIT;
  assign read_array = i_read_address[ARRAY_LSB+:ARRAY_W];
  assign read_bucket = i_read_address[WORD_LSB+:BUCKET_W];
  assign read_ctrl = i_read_address == OFFSET_LIMIT_CTRL;

  always_comb begin
    read_value = '0;
    if (read_in_block) begin
      case (read_array)
        ARRAY_CTRL: begin
          if (read_ctrl) begin
            read_value[LIMIT_CTRL_ENABLE+:LIMIT_CTRL_ENABLE_W] = enable_r;
          end
        end
        ARRAY_PERIOD: read_value[LIMIT_PERIOD_VALUE+:LIMIT_PERIOD_VALUE_W] = period_r[read_bucket];
        ARRAY_BURST: read_value[LIMIT_BURST_VALUE+:LIMIT_BURST_VALUE_W] = burst_r[read_bucket];
        ARRAY_LEVEL: read_value[LIMIT_LEVEL_VALUE+:LIMIT_LEVEL_VALUE_W] = i_level[read_bucket];
        default: read_value = '0;
      endcase
    end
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
  assign o_enable = enable_r;
  assign o_period = period_r;
  assign o_period_write = period_write_r;
  assign o_burst = burst_r;

  // Assertions
`ifndef SYNTHESIS
  logic [2*NUM_BUCKETS:0] selects;

  assign selects = {select_ctrl, select_period, select_burst};

  one_select_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) $onehot0(selects))
  else $error("oph_csr_limit: one write selects two registers");

  // A period write is reported once, in the cycle after its commit
  period_write_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) $past(
      i_rst_n
  ) && o_period_write != '0 |-> $onehot(
      o_period_write
  ) && $past(
      i_write
  ) && $past(
      select_period
  ) == o_period_write)
  else $error("oph_csr_limit: period write %b without its write", o_period_write);

  // Each register takes the written bytes and keeps the others
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : gen_bucket_check
    period_bytes_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && select_period[b] |=> o_period[b] == $past(
        limit_period_t'(merge_bytes(csr_data_t'(o_period[b]), i_write_data, i_write_strobe))
    ))
    else $error("oph_csr_limit: LIMIT_PERIOD[%0d] written wrong", b);

    burst_bytes_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && select_burst[b] |=> o_burst[b] == $past(
        limit_burst_t'(merge_bytes(csr_data_t'(o_burst[b]), i_write_data, i_write_strobe))
    ))
    else $error("oph_csr_limit: LIMIT_BURST[%0d] written wrong", b);

    period_kept_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && !select_period[b] |=> $stable(
        o_period[b]
    ))
    else $error("oph_csr_limit: LIMIT_PERIOD[%0d] changed without a write", b);

    burst_kept_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
        i_rst_n && !select_burst[b] |=> $stable(
        o_burst[b]
    ))
    else $error("oph_csr_limit: LIMIT_BURST[%0d] changed without a write", b);
  end

  enable_kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && !select_ctrl |=> $stable(
      o_enable
  ))
  else $error("oph_csr_limit: LIMIT_CTRL changed without a write");

  reset_values_a :
  assert property (@(posedge i_clk) !i_rst_n |=>
      o_enable == '0 && o_period == '0 && o_burst == '0 && o_period_write == '0)
  else $error("oph_csr_limit: register out of reset with a value");
`endif

endmodule
