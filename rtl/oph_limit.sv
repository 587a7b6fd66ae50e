// Trigger limits

module oph_limit
  import oph_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_decision_valid,
  input  decision_t                       i_decision,
  input  logic          [NUM_CLASSES-1:0] i_class_en,
  input  bucket_mask_t                    i_enable,
  input  limit_period_t [NUM_BUCKETS-1:0] i_period,
  input  bucket_mask_t                    i_period_write,
  input  limit_burst_t  [NUM_BUCKETS-1:0] i_burst,
  output limit_burst_t  [NUM_BUCKETS-1:0] o_level,
  output bucket_mask_t                    o_count_limited,
  output logic                            o_trigger_valid,
  output decision_t                       o_trigger,
  output logic          [NUM_CLASSES-1:0] o_class_en,
  output logic                            o_idle
);

  localparam int PIPE_STAGES = 1;

  // Decision read in cycle T - 1
  logic mapped;
  bucket_mask_t bucket_hit;
  bucket_mask_t take;
  logic limited;

  // Settings in effect, one cycle behind the register block
  bucket_mask_t enabled_r;
  limit_period_t [NUM_BUCKETS-1:0] period_r;
  limit_burst_t [NUM_BUCKETS-1:0] burst_r;

  // Period counters
  // left_r is 1 in the cycle a token is due, and due_r flags that cycle a cycle early.
  bucket_mask_t running_r;
  bucket_mask_t due_r;
  limit_period_t [NUM_BUCKETS-1:0] left_r;
  limit_period_t [NUM_BUCKETS-1:0] left_less;
  bucket_mask_t reload;
  bucket_mask_t period_nearer;
  bucket_mask_t left_nearer;
  bucket_mask_t take_period;
  bucket_mask_t take_less;
  bucket_mask_t take_new;
  bucket_mask_t near_due;
  bucket_mask_t running_nxt;
  bucket_mask_t due_nxt;
  limit_period_t [NUM_BUCKETS-1:0] left_nxt;

  // Token counts
  limit_burst_t [NUM_BUCKETS-1:0] level_r;
  bucket_mask_t nonzero_r;
  bucket_mask_t add;
  bucket_mask_t above;
  limit_burst_t [NUM_BUCKETS-1:0] level_more;
  limit_burst_t [NUM_BUCKETS-1:0] level_less;
  bucket_mask_t fill;
  bucket_mask_t step_up;
  bucket_mask_t step_down;
  bucket_mask_t hold;
  limit_burst_t [NUM_BUCKETS-1:0] level_nxt;

  // Trigger register
  decision_t kept;
  decision_t kept_r;
  logic trigger_valid_r;
  logic pass_r;
  code_t code_r;
  logic limited_r;
  bucket_mask_t count_limited_r;
  logic [NUM_CLASSES-1:0] class_en_r;

  if (LIMIT_STAGES != PIPE_STAGES) begin : gen_stage_check
    $error("oph_limit implements LIMIT_STAGES = 1");
  end

  // Find the decision's bucket, taking a token when it holds one and limiting otherwise
  assign mapped = i_decision_valid && i_decision.pass && !i_decision.target.none;

  always_comb begin
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      bucket_hit[b] = mapped && (i_decision.target.bucket == BUCKET_W'(b)) && enabled_r[b];
      take[b] = bucket_hit[b] && nonzero_r[b];
    end
  end

  assign limited = |(bucket_hit & ~nonzero_r);

  // Sample the settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r <= '0;
      period_r  <= '0;
      burst_r   <= '0;
    end else begin
      enabled_r <= i_enable;
      period_r  <= i_period;
      burst_r   <= i_burst;
    end
  end

  // Schedule the next token of each bucket
  // A rewrite moves the next token to the nearer of the one scheduled and one new period
  // away. One compare of the cycles left with the new period picks it, to keep the counter's
  // select short.
  always_comb begin
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      left_less[b] = left_r[b] - 1'b1;
      reload[b] = !enabled_r[b] || i_period_write[b];
      period_nearer[b] = (period_r[b] <= i_period[b]);
      left_nearer[b] = (left_r[b] <= i_period[b]);

      // Pick the old period, the count less one or the new period
      take_period[b] = due_r[b] && (!reload[b] || (running_r[b] && period_nearer[b]));
      take_less[b] = !due_r[b] && (!reload[b] || (running_r[b] && left_nearer[b]));
      take_new[b] = !take_period[b] && !take_less[b];
      left_nxt[b] = ({LIMIT_PERIOD_W{take_period[b]}} & period_r[b])
          | ({LIMIT_PERIOD_W{take_less[b]}} & left_less[b])
          | ({LIMIT_PERIOD_W{take_new[b]}} & i_period[b]);

      // Flag the token due next cycle from the candidates, not from the selected count
      near_due[b] = running_r[b] && (due_r[b] ? (period_r[b] == LIMIT_PERIOD_W'(1))
          : (left_r[b] == LIMIT_PERIOD_W'(2)));
      if (!i_enable[b]) begin
        running_nxt[b] = 1'b0;
        due_nxt[b] = 1'b0;
      end else if (reload[b]) begin
        running_nxt[b] = (i_period[b] != '0);
        due_nxt[b] = running_nxt[b] && ((i_period[b] == LIMIT_PERIOD_W'(1)) || near_due[b]);
      end else begin
        running_nxt[b] = running_r[b];
        due_nxt[b] = near_due[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
      due_r <= '0;
    end else begin
      running_r <= running_nxt;
      due_r <= due_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r <= '0;
    end else begin
      left_r <= left_nxt;
    end
  end

  // Move each level by at most one and clamp it to the burst of the next cycle
  // Because the level moves by one at most, one magnitude compare of the old level with the
  // new burst decides the clamp: a level above it becomes the burst, and a level equal to
  // it takes no token.
  always_comb begin
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      add[b] = due_r[b] && (level_r[b] < burst_r[b]);
      above[b] = (level_r[b] > i_burst[b]);
      level_more[b] = level_r[b] + 1'b1;
      level_less[b] = level_r[b] - 1'b1;

      fill[b] = i_enable[b] && (!enabled_r[b] || above[b]);
      step_up[b] = i_enable[b] && enabled_r[b] && !above[b] && add[b] && !take[b]
          && (level_r[b] != i_burst[b]);
      step_down[b] = i_enable[b] && enabled_r[b] && !above[b] && take[b] && !add[b];
      hold[b] = i_enable[b] && enabled_r[b] && !above[b] && !step_up[b] && !step_down[b];
      level_nxt[b] = ({LIMIT_BURST_W{fill[b]}} & i_burst[b])
          | ({LIMIT_BURST_W{step_up[b]}} & level_more[b])
          | ({LIMIT_BURST_W{step_down[b]}} & level_less[b])
          | ({LIMIT_BURST_W{hold[b]}} & level_r[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r   <= '0;
      nonzero_r <= '0;
    end else begin
      level_r <= level_nxt;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        nonzero_r[b] <= (level_nxt[b] != '0);
      end
    end
  end

  // Register the decision, pass, code and limited flag apart from the rest
  // The rest loads in every cycle without an enable: decide holds its decision register
  // until the next decision, so this copy holds too, and no enable has to reach 320 flops.
  always_comb begin
    kept = i_decision;
    kept.pass = 1'b0;
    kept.code = '0;
    kept.limited = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    kept_r <= kept;
    class_en_r <= i_class_en;
  end

  always_ff @(posedge i_clk) begin
    if (i_decision_valid) begin
      pass_r <= i_decision.pass && !limited;
      code_r <= limited ? '0 : i_decision.code;
      limited_r <= limited;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_valid_r <= 1'b0;
      count_limited_r <= '0;
    end else begin
      trigger_valid_r <= i_decision_valid;
      count_limited_r <= bucket_hit & ~nonzero_r;
    end
  end

  always_comb begin
    o_trigger = kept_r;
    o_trigger.pass = pass_r;
    o_trigger.code = code_r;
    o_trigger.limited = limited_r;
  end

  assign o_trigger_valid = trigger_valid_r;
  assign o_level = level_r;
  assign o_count_limited = count_limited_r;
  assign o_class_en = class_en_r;
  assign o_idle = !trigger_valid_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  // Fields of a decision that the limiter never changes
  function automatic decision_t kept_fields(input decision_t decision);
    decision_t fields;
    fields = decision;
    fields.pass = 1'b0;
    fields.code = '0;
    fields.limited = 1'b0;
    return fields;
  endfunction

  logic empty_bucket;

  assign empty_bucket = i_decision.pass && !i_decision.target.none
      && enabled_r[i_decision.target.bucket] && (level_r[i_decision.target.bucket] == '0);

  // One trigger per decision, exactly LIMIT_STAGES later
  trigger_made_a :
  assert property (i_rst_n && i_decision_valid |-> ##LIMIT_STAGES o_trigger_valid)
  else $error("oph_limit: decision without its trigger");

  trigger_source_a :
  assert property ($past(i_rst_n) && o_trigger_valid |-> $past(i_decision_valid, LIMIT_STAGES))
  else $error("oph_limit: trigger without a decision");

  // Limited exactly when the decision passed and its enabled bucket was empty
  limited_empty_a :
  assert property ($past(i_rst_n) && o_trigger_valid |-> o_trigger.limited == $past(empty_bucket))
  else $error("oph_limit: limited flag %0d apart from the bucket state", o_trigger.limited);

  limited_verdict_a :
  assert property (o_trigger_valid && o_trigger.limited |-> !o_trigger.pass && o_trigger.code == '0)
  else $error("oph_limit: limited trigger with a pass or a code");

  pass_kept_a :
  assert property ($past(
    i_rst_n
  ) && o_trigger_valid && !o_trigger.limited |-> o_trigger.pass == $past(
    i_decision.pass
  ))
  else $error("oph_limit: pass changed on a trigger that was not limited");

  code_kept_a :
  assert property ($past(
    i_rst_n
  ) && o_trigger_valid && !o_trigger.limited |-> o_trigger.code == $past(
    i_decision.code
  ))
  else $error("oph_limit: code changed on a trigger that was not limited");

  fields_kept_a :
  assert property ($past(
    i_rst_n
  ) && o_trigger_valid |-> kept_fields(
    o_trigger
  ) == $past(
    kept_fields(i_decision)
  ))
  else $error("oph_limit: trigger field changed");

  count_limited_a :
  assert property (o_count_limited == ({NUM_BUCKETS{o_trigger_valid && o_trigger.limited}}
                                       & (bucket_mask_t'(1) << o_trigger.target.bucket)))
  else $error("oph_limit: limited count %b apart from the trigger", o_count_limited);

  idle_a :
  assert property (o_idle |-> !o_trigger_valid)
  else $error("oph_limit: idle with a trigger leaving");

  // The register block changes a period only with its write pulse
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : gen_bucket_check
    period_write_a :
    assert property ($past(i_rst_n) && i_period[b] != $past(i_period[b]) |-> i_period_write[b])
    else $error("oph_limit: period of bucket %0d changed without a write", b);

    // The level stays within the burst in effect and is 0 while the bucket is disabled
    level_burst_a :
    assert property (level_r[b] <= burst_r[b])
    else $error("oph_limit: bucket %0d level above its burst", b);

    level_disabled_a :
    assert property (!enabled_r[b] |-> level_r[b] == '0)
    else $error("oph_limit: disabled bucket %0d holds %0d tokens", b, level_r[b]);

    nonzero_a :
    assert property (nonzero_r[b] == (level_r[b] != '0))
    else $error("oph_limit: bucket %0d nonzero flag apart from its level", b);

    // The counter runs only while enabled with a period, and flags its last cycle
    running_a :
    assert property (running_r[b] |-> enabled_r[b] && period_r[b] != '0)
    else $error("oph_limit: bucket %0d counter runs disabled or with period 0", b);

    due_a :
    assert property (due_r[b] == (running_r[b] && left_r[b] == LIMIT_PERIOD_W'(1)))
    else $error("oph_limit: bucket %0d due flag apart from its counter", b);

    left_bound_a :
    assert property (running_r[b] |-> left_r[b] != '0 && left_r[b] <= period_r[b])
    else $error("oph_limit: bucket %0d counter %0d outside its period", b, left_r[b]);
  end
`endif

endmodule
