// Trigger limit cover points

module oph_cover_limit
  import oph_pkg::*;
(
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_decision_valid,
  input logic                            i_pass,
  input logic                            i_none,
  input logic          [   BUCKET_W-1:0] i_bucket,
  input bucket_mask_t                    i_enable,
  input bucket_mask_t                    i_enabled,
  input bucket_mask_t                    i_running,
  input bucket_mask_t                    i_period_write,
  input bucket_mask_t                    i_period_new,
  input limit_period_t [NUM_BUCKETS-1:0] i_period,
  input limit_period_t [NUM_BUCKETS-1:0] i_period_effect,
  input limit_burst_t  [NUM_BUCKETS-1:0] i_burst,
  input limit_burst_t  [NUM_BUCKETS-1:0] i_burst_effect,
  input limit_burst_t  [NUM_BUCKETS-1:0] i_level,
  input bucket_mask_t                    i_due,
  input bucket_mask_t                    i_add,
  input bucket_mask_t                    i_take,
  input bucket_mask_t                    i_count_limited
);

  logic mapped;
  logic bucket_enabled;
  logic enable_meets_decision;
  logic disable_meets_decision;
  logic burst_zero_limited;
  bucket_mask_t burst_written;
  bucket_mask_t burst_below;
  bucket_mask_t burst_at;
  bucket_mask_t burst_above;
  bucket_mask_t full;
  bucket_mask_t period_same;
  bucket_mask_t period_larger;
  bucket_mask_t period_zero;
  bucket_mask_t period_written_zero;

  // Sort each bucket's burst write against its level, and its period write against the old
  always_comb begin
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      burst_written[b] = (i_burst[b] != i_burst_effect[b]) && i_enable[b] && i_enabled[b];
      burst_below[b] = burst_written[b] && (i_burst[b] < i_level[b]);
      burst_at[b] = burst_written[b] && (i_burst[b] == i_level[b]);
      burst_above[b] = burst_written[b] && (i_burst[b] > i_level[b]);
      full[b] = (i_level[b] == i_burst_effect[b]);
      period_same[b] = (i_period[b] == i_period_effect[b]);
      period_larger[b] = (i_period[b] > i_period_effect[b]);
      period_zero[b] = (i_period_effect[b] == '0);
      period_written_zero[b] = (i_period[b] == '0);
    end
  end

  // Look up the bucket that the decision reads
  assign mapped = i_decision_valid && i_pass && !i_none;
  assign bucket_enabled = i_enabled[i_bucket];

  // Find an enable or a disable written in the cycle that a decision reads the bucket
  assign enable_meets_decision = mapped && i_enable[i_bucket] && !bucket_enabled;
  assign disable_meets_decision = mapped && !i_enable[i_bucket] && bucket_enabled;

  // Find a decision limited by a burst of 0
  assign burst_zero_limited = mapped && bucket_enabled && (i_burst_effect[i_bucket] == '0);

  // A limited decision of every bucket
  c_limited_bucket_0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[0]);

  c_limited_bucket_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[1]);

  c_limited_bucket_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[2]);

  c_limited_bucket_3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[3]);

  c_limited_bucket_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[4]);

  c_limited_bucket_5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[5]);

  c_limited_bucket_6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[6]);

  c_limited_bucket_7 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[7]);

  // Map entries of no bucket, and decisions that do not pass
  c_map_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_decision_valid && i_pass && i_none);

  c_not_passed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_decision_valid && !i_pass && !i_none && i_enabled[i_bucket]);

  // Tokens and takes
  c_take_and_add :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_take & i_add) != '0);

  c_token_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_due & i_enabled & full) != '0);

  // Burst writes below, at and above the level, in the cycle of a token add
  c_burst_add_below :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (burst_below & i_add) != '0);

  c_burst_add_at :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (burst_at & i_add) != '0);

  c_burst_add_above :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (burst_above & i_add) != '0);

  // Burst writes below, at and above the level, in the cycle of a take
  c_burst_take_below :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (burst_below & i_take) != '0);

  c_burst_take_at :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (burst_at & i_take) != '0);

  c_burst_take_above :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (burst_above & i_take) != '0);

  // Period rewrites that keep the scheduled token and that bring it nearer
  c_period_rewrite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_period_write & i_enabled & i_running & ~i_period_new) != '0);

  c_period_nearer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_period_write & i_enabled & i_running & i_period_new) != '0);

  c_period_from_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_period_write & i_enabled & i_enable & ~i_running) != '0);

  // Period rewrites with the same and a larger value in the cycle a token is due
  c_period_same_at_due :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_period_write & i_due & i_enable & period_same) != '0);

  c_period_larger_at_due :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_period_write & i_due & i_enable & period_larger) != '0);

  // Period 0: a running count stopped, and tokens taken that only the enable gave
  c_period_to_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_period_write & i_running & i_enable & period_written_zero) != '0);

  c_period_zero_take :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (i_take & period_zero) != '0);

  // Burst 0 limiting a decision
  c_burst_zero_limited :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) burst_zero_limited);

  // Enables and disables in the cycle of a decision
  c_enable_meets_decision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enable_meets_decision);

  c_disable_meets_decision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) disable_meets_decision);

endmodule

bind oph_limit oph_cover_limit u_cover (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_decision_valid(i_decision_valid),
  .i_pass          (i_decision.pass),
  .i_none          (i_decision.target.none),
  .i_bucket        (i_decision.target.bucket),
  .i_enable        (i_enable),
  .i_enabled       (enabled_r),
  .i_running       (running_r),
  .i_period_write  (i_period_write),
  .i_period_new    (take_new),
  .i_period        (i_period),
  .i_period_effect (period_r),
  .i_burst         (i_burst),
  .i_burst_effect  (burst_r),
  .i_level         (level_r),
  .i_due           (due_r),
  .i_add           (add),
  .i_take          (take),
  .i_count_limited (o_count_limited)
);
