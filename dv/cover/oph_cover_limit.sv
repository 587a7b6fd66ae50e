// Trigger limit cover points

module oph_cover_limit
  import oph_pkg::*;
(
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic                           i_decision_valid,
  input logic                           i_pass,
  input logic                           i_none,
  input logic         [   BUCKET_W-1:0] i_bucket,
  input bucket_mask_t                   i_enable,
  input bucket_mask_t                   i_enabled,
  input bucket_mask_t                   i_running,
  input bucket_mask_t                   i_period_write,
  input bucket_mask_t                   i_period_new,
  input limit_burst_t [NUM_BUCKETS-1:0] i_burst,
  input limit_burst_t [NUM_BUCKETS-1:0] i_burst_effect,
  input limit_burst_t [NUM_BUCKETS-1:0] i_level,
  input bucket_mask_t                   i_due,
  input bucket_mask_t                   i_add,
  input bucket_mask_t                   i_take,
  input bucket_mask_t                   i_count_limited
);

  logic enable_meets_decision;
  bucket_mask_t burst_changed;
  bucket_mask_t burst_below;
  bucket_mask_t full;

  // Find burst writes, those below the level, and full buckets
  always_comb begin
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      burst_changed[b] = (i_burst[b] != i_burst_effect[b]);
      burst_below[b] = burst_changed[b] && (i_burst[b] < i_level[b]);
      full[b] = (i_level[b] == i_burst_effect[b]);
    end
  end

  // Find a decision that reads a bucket whose enable is written in the same cycle
  assign enable_meets_decision = i_decision_valid && i_pass && !i_none
      && (i_enable[i_bucket] != i_enabled[i_bucket]);

  // A limited decision of every bucket
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : gen_bucket
    c_limited :
    cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_limited[b]);
  end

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

  // Burst writes meeting a token add, and lowering the level
  c_burst_meets_add :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (burst_changed & i_add) != '0);

  c_burst_below_level :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    (burst_below & i_enabled & i_enable) != '0);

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

  // Enables and disables in the cycle of a decision
  c_enable_meets_decision :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) enable_meets_decision);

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
  .i_burst         (i_burst),
  .i_burst_effect  (burst_r),
  .i_level         (level_r),
  .i_due           (due_r),
  .i_add           (add),
  .i_take          (take),
  .i_count_limited (o_count_limited)
);
