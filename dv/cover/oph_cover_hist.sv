// Histogram cover points

module oph_cover_hist
  import oph_pkg::*;
(
  input logic                                                            i_clk,
  input logic                                                            i_rst_n,
  input logic                                                            i_decision_valid,
  input logic                                                            i_uncorrectable,
  input logic    [     NUM_CLASSES-1:0]                                  i_class_en,
  input logic                                                            i_enable,
  input logic                                                            i_mode,
  input logic                                                            i_bank_selected,
  input logic                                                            i_clearing,
  input logic                                                            i_eligible,
  input logic    [     NUM_CLASSES-1:0]                                  i_targets,
  input logic                                                            i_refuse,
  input logic                                                            i_events_at_limit,
  input logic                                                            i_clear_start,
  input logic                                                            i_write_ctrl,
  input logic                                                            i_write_enable_bit,
  input logic                                                            i_write_hold,
  input logic                                                            i_write,
  input logic    [     NUM_REGIONS-1:0]                                  i_write_shift,
  input logic    [  HIST_SHIFT_W-1:0]                                    i_shift_data,
  input logic                                                            i_bin_wait,
  input logic                                                            i_bin_busy,
  input class_t                                                          i_bin_class,
  input logic    [HIST_WORD_ADDR_W-1:0]                                  i_bin_address,
  input logic    [                 3:0]                                  i_stage_valid,
  input logic    [                 3:0][NUM_CLASSES-1:0]                 i_stage_targets,
  input region_t [                 3:0]                                  i_stage_region,
  input logic    [                 3:0][NUM_CLASSES-1:0][HIST_BIN_W-1:0] i_stage_bin
);

  logic held_r;
  logic shift_clamped;
  logic bin_meets_update;

  // Find a shift write above the limit
  always_comb begin
    shift_clamped = 1'b0;
    for (int r = 0; r < NUM_REGIONS; r++) begin
      shift_clamped |= i_write_shift[r] && (i_shift_data > HIST_SHIFT_W'(HIST_SHIFT_MAX));
    end
  end

  // Find an update of the read's word still to be written, stages 3 to 6
  always_comb begin
    bin_meets_update = 1'b0;
    for (int s = 0; s < 4; s++) begin
      bin_meets_update |= i_stage_valid[s] && i_stage_targets[s][i_bin_class]
          && ({i_stage_region[s], i_stage_bin[s][i_bin_class]} == i_bin_address);
    end
  end

  // Remember a held write until it commits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_write) begin
      held_r <= 1'b0;
    end else if (i_write_hold) begin
      held_r <= 1'b1;
    end
  end

  // Modes
  c_winner :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_eligible && !i_mode);

  c_all_classes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_eligible && i_mode && i_targets == '1);

  c_all_some :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_eligible && i_mode && !$onehot(
    i_targets
  ) && i_targets != '1);

  // Events left out
  c_bank_masked :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decision_valid && i_enable && !i_bank_selected && !i_clearing);

  c_uncorrectable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decision_valid && i_enable && i_bank_selected && i_uncorrectable);

  c_no_class :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decision_valid && i_enable && i_bank_selected && i_class_en == '0);

  c_during_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decision_valid && i_enable && i_bank_selected && i_clearing);

  // Saturation
  // A bin never counts past HIST_EVENTS, so an event is refused only with HIST_EVENTS at its
  // limit, whether or not one of its bins is too.
  c_saturated_events :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_refuse && i_events_at_limit);

  // Clear and disable
  c_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_start && !i_clearing);

  c_clear_again :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_clear_start && i_clearing);

  c_disable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_ctrl && i_enable && !i_write_enable_bit);

  c_shift_clamped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) shift_clamped);

  // A held write, and its commit
  c_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write_hold);

  c_held_commit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write && held_r);

  // Bin reads meeting updates
  c_read_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bin_wait && i_bin_busy);

  c_read_same_bin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bin_wait && bin_meets_update);

  c_read_clearing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bin_wait && i_clearing);

endmodule

bind oph_hist oph_cover_hist u_cover (
  .i_clk             (i_clk),
  .i_rst_n           (i_rst_n),
  .i_decision_valid  (i_decision_valid),
  .i_uncorrectable   (i_decision.uncorrectable),
  .i_class_en        (i_class_en),
  .i_enable          (enable_r),
  .i_mode            (mode_r[0][0]),
  .i_bank_selected   (bank_selected),
  .i_clearing        (clearing_r),
  .i_eligible        (eligible),
  .i_targets         (targets),
  .i_refuse          (refuse),
  .i_events_at_limit (events_at_limit),
  .i_clear_start     (clear_start),
  .i_write_ctrl      (write_ctrl),
  .i_write_enable_bit(ctrl_bytes[HIST_CTRL_ENABLE/8] ? i_write_data[HIST_CTRL_ENABLE] : enable_r),
  .i_write_hold      (o_write_hold),
  .i_write           (i_write),
  .i_write_shift     (i_write_strobe[0] ? write_shift : '0),
  .i_shift_data      (i_write_data[HIST_SHIFT_W-1:0]),
  .i_bin_wait        (bin_wait_r),
  .i_bin_busy        (bin_busy),
  .i_bin_class       (bin_class_r),
  .i_bin_address     (bin_address_r),
  .i_stage_valid     ({s6_valid_r, s5_valid_r, s4_valid_r, s3_valid_r}),
  .i_stage_targets   ({s6_targets_r, s5_targets_r, s4_targets_r, s3_targets_r}),
  .i_stage_region    ({s6_region_r, s5_region_r, s4_region_r, s3_region_r}),
  .i_stage_bin       ({s6_bin_r, s5_bin_r, s4_bin_r, bin})
);
