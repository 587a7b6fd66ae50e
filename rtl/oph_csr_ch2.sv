// Second sensor channel registers

module oph_csr_ch2
  import oph_pkg::*;
  import oph_csr_pkg::*;
(
  input  logic                                    i_clk,
  input  logic                                    i_rst_n,
  input  logic                                    i_write,
  input  csr_addr_t                               i_write_address,
  input  csr_data_t                               i_write_data,
  input  csr_strb_t                               i_write_strobe,
  input  csr_slices_t                             i_read,
  input  csr_addr_t                               i_read_address,
  output csr_data_t                               o_read_data,
  output logic           [CH2_SETTING_COPIES-1:0] o_enable,
  output logic           [            BEAT_W-1:0] o_beat,
  output ch2_tolerance_t                          o_tol_x,
  output ch2_tolerance_t                          o_tol_y,
  output ch2_age_t       [CH2_SETTING_COPIES-1:0] o_age,
  input  ch2_count_t                              i_entries
);

  // Write selects
  logic select_ctrl;
  logic select_tol_x;
  logic select_tol_y;
  logic select_age;
  logic [BEAT_W-1:0] beat_written;

  // Registers
  // ENABLE and CH2_AGE are kept in copies written together, because the record buffer
  // compares every entry with them in the cycle of the write.
  logic [CH2_SETTING_COPIES-1:0] enable_r;
  logic [BEAT_W-1:0] beat_r;
  ch2_tolerance_t tol_x_r;
  ch2_tolerance_t tol_y_r;
  ch2_age_t [CH2_SETTING_COPIES-1:0] age_r;

  // Read
  csr_data_t read_value;
  csr_data_t read_data_r;

  // Decode the write address
  assign select_ctrl  = i_write && (i_write_address == OFFSET_CH2_CTRL);
  assign select_tol_x = i_write && (i_write_address == OFFSET_CH2_TOL_X);
  assign select_tol_y = i_write && (i_write_address == OFFSET_CH2_TOL_Y);
  assign select_age   = i_write && (i_write_address == OFFSET_CH2_AGE);

  // Store a BEAT past the last pair of beats as the last pair
  assign beat_written = i_write_data[CH2_CTRL_BEAT+:CH2_CTRL_BEAT_W];

  // Write the registers, each byte under its own strobe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= '0;
      beat_r   <= '0;
      tol_x_r  <= '0;
      tol_y_r  <= '0;
      age_r    <= {CH2_SETTING_COPIES{CH2_AGE_RESET}};
    end else begin
      if (select_ctrl && i_write_strobe[field_byte(CH2_CTRL_ENABLE)]) begin
        enable_r <= {CH2_SETTING_COPIES{i_write_data[CH2_CTRL_ENABLE]}};
      end
      if (select_ctrl && i_write_strobe[field_byte(CH2_CTRL_BEAT)]) begin
        beat_r <= (beat_written > CH2_BEAT_LAST) ? CH2_BEAT_LAST : beat_written;
      end
      for (int i = 0; i < CH2_TOL_VALUE_W; i++) begin
        if (select_tol_x && i_write_strobe[field_byte(CH2_TOL_VALUE+i)]) begin
          tol_x_r[i] <= i_write_data[CH2_TOL_VALUE+i];
        end
        if (select_tol_y && i_write_strobe[field_byte(CH2_TOL_VALUE+i)]) begin
          tol_y_r[i] <= i_write_data[CH2_TOL_VALUE+i];
        end
      end
      for (int i = 0; i < CH2_AGE_VALUE_W; i++) begin
        if (select_age && i_write_strobe[field_byte(CH2_AGE_VALUE+i)]) begin
          for (int c = 0; c < CH2_SETTING_COPIES; c++) begin
            age_r[c][i] <= i_write_data[CH2_AGE_VALUE+i];
          end
        end
      end
    end
  end

  // Select the read value
  always_comb begin
    read_value = '0;
    case (i_read_address)
      OFFSET_CH2_CTRL: begin
        read_value[CH2_CTRL_ENABLE] = enable_r[0];
        read_value[CH2_CTRL_BEAT+:CH2_CTRL_BEAT_W] = beat_r;
      end
      OFFSET_CH2_TOL_X: read_value[CH2_TOL_VALUE+:CH2_TOL_VALUE_W] = tol_x_r;
      OFFSET_CH2_TOL_Y: read_value[CH2_TOL_VALUE+:CH2_TOL_VALUE_W] = tol_y_r;
      OFFSET_CH2_AGE: read_value[CH2_AGE_VALUE+:CH2_AGE_VALUE_W] = age_r[0];
      OFFSET_CH2_STATUS: read_value[CH2_STATUS_ENTRIES+:CH2_STATUS_ENTRIES_W] = i_entries;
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
  assign o_enable = enable_r;
  assign o_beat = beat_r;
  assign o_tol_x = tol_x_r;
  assign o_tol_y = tol_y_r;
  assign o_age = age_r;

  // Assertions
`ifndef SYNTHESIS
  // The copies of ENABLE and CH2_AGE agree
  setting_copies_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      enable_r == {CH2_SETTING_COPIES{enable_r[0]}}
      && age_r == {CH2_SETTING_COPIES{age_r[0]}})
  else $error("oph_csr_ch2: copies of ENABLE or CH2_AGE differ");

  one_select_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n)) $onehot0(
    {select_ctrl, select_tol_x, select_tol_y, select_age}
  ))
  else $error("oph_csr_ch2: one write selects two registers");

  // BEAT names the first of two beats of an event
  beat_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   o_beat <= CH2_BEAT_LAST)
  else $error("oph_csr_ch2: BEAT %0d past the last pair of beats", o_beat);

  // Each register takes the written bytes and keeps the others
  tol_x_bytes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && select_tol_x |=> o_tol_x == $past(
    ch2_tolerance_t'(merge_bytes(csr_data_t'(o_tol_x), i_write_data, i_write_strobe))
  ))
  else $error("oph_csr_ch2: CH2_TOL_X written wrong");

  tol_y_bytes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
      i_rst_n && select_tol_y |=> o_tol_y == $past(
    ch2_tolerance_t'(merge_bytes(csr_data_t'(o_tol_y), i_write_data, i_write_strobe))
  ))
  else $error("oph_csr_ch2: CH2_TOL_Y written wrong");

  age_bytes_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && select_age |=> o_age[0] == $past(
    ch2_age_t'(merge_bytes(csr_data_t'(o_age[0]), i_write_data, i_write_strobe))
  ))
  else $error("oph_csr_ch2: CH2_AGE written wrong");

  kept_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !$sampled(i_rst_n))
                   i_rst_n && !i_write |=> $stable(
    {o_enable, o_beat, o_tol_x, o_tol_y, o_age}
  ))
  else $error("oph_csr_ch2: register changed without a write");

  reset_values_a :
  assert property (@(posedge i_clk) !i_rst_n |=>
      o_enable == '0 && o_beat == '0 && o_tol_x == '0 && o_tol_y == '0
      && o_age == {CH2_SETTING_COPIES{CH2_AGE_RESET}})
  else $error("oph_csr_ch2: register out of reset with a value");
`endif

endmodule
