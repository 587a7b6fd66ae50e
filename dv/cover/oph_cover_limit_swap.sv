// Limiter cover points of the top level

module oph_cover_limit_swap
  import oph_pkg::*;
(
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic                           i_decision_valid,
  input logic                           i_pass,
  input logic                           i_none,
  input logic         [   BUCKET_W-1:0] i_bucket,
  input bank_t                          i_bank,
  input bucket_mask_t                   i_enabled,
  input bucket_mask_t                   i_take,
  input limit_burst_t [NUM_BUCKETS-1:0] i_level
);

  logic limited_across_swap;
  bucket_mask_t taken_r;
  bank_t [NUM_BUCKETS-1:0] taker_bank_r;

  // Keep the bank of the decision that took each bucket's last token
  // A disabled bucket forgets its taker, because the enable refills it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else begin
      taken_r <= (taken_r | i_take) & i_enabled;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      if (i_take[b]) begin
        taker_bank_r[b] <= i_bank;
      end
    end
  end

  // Find a decision of one bank limited by a bucket that the other bank emptied
  // Decisions of both banks meet in the decided stream only across a swap. Only the top-level
  // bench lists this module, because the limiter's own bench sends decisions of random banks.
  assign limited_across_swap = i_decision_valid && i_pass && !i_none && i_enabled[i_bucket]
      && (i_level[i_bucket] == '0) && taken_r[i_bucket] && (taker_bank_r[i_bucket] != i_bank);

  c_limited_across_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) limited_across_swap);

endmodule

bind oph_limit oph_cover_limit_swap u_cover_swap (
  .i_clk           (i_clk),
  .i_rst_n         (i_rst_n),
  .i_decision_valid(i_decision_valid),
  .i_pass          (i_decision.pass),
  .i_none          (i_decision.target.none),
  .i_bucket        (i_decision.target.bucket),
  .i_bank          (i_decision.bank),
  .i_enabled       (enabled_r),
  .i_take          (take),
  .i_level         (level_r)
);
