// Trigger limit proof wrapper

module oph_formal_limit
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
  output decision_t                       o_trigger
);

  logic [NUM_CLASSES-1:0] class_en_out;
  logic idle;

  oph_limit u_limit (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_decision_valid(i_decision_valid),
    .i_decision      (i_decision),
    .i_class_en      (i_class_en),
    .i_enable        (i_enable),
    .i_period        (i_period),
    .i_period_write  (i_period_write),
    .i_burst         (i_burst),
    .o_level         (o_level),
    .o_count_limited (o_count_limited),
    .o_trigger_valid (o_trigger_valid),
    .o_trigger       (o_trigger),
    .o_class_en      (class_en_out),
    .o_idle          (idle)
  );

  // Fields of a decision that limiting leaves alone
  function automatic decision_t kept_fields(input decision_t decision);
    decision_t fields;
    fields = decision;
    fields.pass = 1'b0;
    fields.code = '0;
    fields.limited = 1'b0;
    return fields;
  endfunction

  // Buckets of the specification
  // enabled_r is the enable in effect, period_r the period register of the cycle before and
  // burst_r the burst in effect. wait_r counts the cycles to the next token, 0 in the cycle
  // it is due, and means something only while scheduled_r is set.
  bucket_mask_t ref_enabled_r;
  limit_period_t [NUM_BUCKETS-1:0] ref_period_r;
  limit_burst_t [NUM_BUCKETS-1:0] ref_burst_r;
  limit_burst_t [NUM_BUCKETS-1:0] ref_level_r;
  bucket_mask_t ref_scheduled_r;
  limit_period_t [NUM_BUCKETS-1:0] ref_wait_r;

  bucket_mask_t ref_due;
  bucket_mask_t ref_reads;
  bucket_mask_t ref_take;
  bucket_mask_t ref_empty;
  logic [NUM_BUCKETS-1:0][LIMIT_BURST_W:0] ref_step;
  limit_burst_t [NUM_BUCKETS-1:0] ref_level_nxt;
  limit_period_t [NUM_BUCKETS-1:0] ref_next;
  limit_period_t [NUM_BUCKETS-1:0] ref_kept_next;

  always_comb begin
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      ref_due[b] = ref_enabled_r[b] && ref_scheduled_r[b] && (ref_wait_r[b] == '0);
      ref_reads[b] = i_decision_valid && i_decision.pass && !i_decision.target.none
          && (int'(i_decision.target.bucket) == b) && ref_enabled_r[b];
      ref_take[b] = ref_reads[b] && (ref_level_r[b] != '0);
      ref_empty[b] = ref_reads[b] && (ref_level_r[b] == '0);

      // Add a token below the burst in effect, take one, then clamp to the next burst
      ref_step[b] = {1'b0, ref_level_r[b]}
          + ((ref_due[b] && (ref_level_r[b] < ref_burst_r[b])) ? 1 : 0)
          - (ref_take[b] ? 1 : 0);
      ref_level_nxt[b] = (ref_step[b] > {1'b0, i_burst[b]}) ? i_burst[b]
          : ref_step[b][LIMIT_BURST_W-1:0];

      // Cycles from this one to the token due next, a due token counting as given
      ref_next[b] = ref_due[b] ? ref_period_r[b] : ref_wait_r[b];

      // A rewrite keeps the nearer of that token and one new period
      ref_kept_next[b] = (ref_scheduled_r[b] && (ref_next[b] < i_period[b])) ? ref_next[b]
          : i_period[b];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_enabled_r <= '0;
      ref_period_r <= '0;
      ref_burst_r <= '0;
      ref_level_r <= '0;
      ref_scheduled_r <= '0;
      ref_wait_r <= '0;
    end else begin
      ref_enabled_r <= i_enable;
      ref_period_r  <= i_period;
      ref_burst_r   <= i_burst;
      for (int b = 0; b < NUM_BUCKETS; b++) begin
        if (!i_enable[b]) begin
          ref_level_r[b] <= '0;
          ref_scheduled_r[b] <= 1'b0;
        end else if (!ref_enabled_r[b]) begin
          ref_level_r[b] <= i_burst[b];
          ref_scheduled_r[b] <= (i_period[b] != '0);
          ref_wait_r[b] <= i_period[b] - 1'b1;
        end else begin
          ref_level_r[b] <= ref_level_nxt[b];
          if (i_period_write[b]) begin
            ref_scheduled_r[b] <= (i_period[b] != '0);
            ref_wait_r[b] <= ref_kept_next[b] - 1'b1;
          end else if (ref_scheduled_r[b]) begin
            ref_wait_r[b] <= ref_next[b] - 1'b1;
          end
        end
      end
    end
  end

  // Expected trigger of the decision of the cycle before
  logic decision_seen_r;
  decision_t decision_r;
  logic limited_r;
  bucket_mask_t count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decision_seen_r <= 1'b0;
      count_r <= '0;
    end else begin
      decision_seen_r <= i_decision_valid;
      count_r <= ref_empty;
    end
    decision_r <= i_decision;
    limited_r  <= |ref_empty;
  end

  // Unit state against the reference
  logic state_match;

  always_comb begin
    state_match = (u_limit.enabled_r == ref_enabled_r) && (u_limit.period_r == ref_period_r)
        && (u_limit.burst_r == ref_burst_r) && (u_limit.trigger_valid_r == decision_seen_r)
        && (u_limit.running_r == (ref_enabled_r & ref_scheduled_r));
    for (int b = 0; b < NUM_BUCKETS; b++) begin
      state_match &= (u_limit.nonzero_r[b] == (u_limit.level_r[b] != '0))
          && (u_limit.due_r[b] == ref_due[b])
          && (!ref_scheduled_r[b] || (ref_enabled_r[b] && ref_period_r[b] != '0
          && ref_wait_r[b] < ref_period_r[b] && u_limit.left_r[b] == ref_wait_r[b] + 1'b1));
    end
  end

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // The register block changes a period only with its write pulse
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : gen_bucket
    period_write_m :
    assume property (@(posedge i_clk) !i_rst_n || i_period_write[b]
                     || i_period[b] == ref_period_r[b]);

    // The level never passes the burst in effect
    level_burst_p :
    assert property (@(posedge i_clk) !i_rst_n || o_level[b] <= ref_burst_r[b]);
  end

  // Every decision leaves exactly one trigger LIMIT_STAGES later, and nothing else does
  trigger_once_p :
  assert property (@(posedge i_clk) !i_rst_n || o_trigger_valid == decision_seen_r);

  // The levels follow the specification's buckets
  level_p :
  assert property (@(posedge i_clk) !i_rst_n || o_level == ref_level_r);

  // Limited exactly when it passed and its enabled bucket was empty, with pass and code 0
  limited_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_trigger_valid
                   || o_trigger.limited == limited_r);

  verdict_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_trigger_valid
                   || (o_trigger.pass == (decision_r.pass && !limited_r)
                   && o_trigger.code == (limited_r ? '0 : decision_r.code)));

  count_p :
  assert property (@(posedge i_clk) !i_rst_n || o_count_limited == count_r);

  // Every other field unchanged
  fields_p :
  assert property (@(posedge i_clk) !i_rst_n || !o_trigger_valid
                   || kept_fields(o_trigger) == kept_fields(decision_r));

  // Strengthen the induction
  state_match_p :
  assert property (@(posedge i_clk) !i_rst_n || state_match);

  // Reach a limited trigger, and a take that meets a token
  limited_c :
  cover property (@(posedge i_clk) i_rst_n && o_trigger_valid && o_trigger.limited);

  take_add_c :
  cover property (@(posedge i_clk) i_rst_n && ref_take[0] && ref_due[0]
                  && ref_level_r[0] < ref_burst_r[0]);
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // The register block changes a period only with its write pulse
  for (genvar b = 0; b < NUM_BUCKETS; b++) begin : gen_bucket
    period_write_m :
    assume property (i_period[b] != ref_period_r[b] |-> i_period_write[b])
    else $error("oph_formal_limit: period of bucket %0d changed without a write", b);

    // The level never passes the burst in effect
    level_burst_p :
    assert property (o_level[b] <= ref_burst_r[b])
    else
      $error(
        "oph_formal_limit: bucket %0d level %0d above the burst %0d", b, o_level[b], ref_burst_r[b]
      );
  end

  // Every decision leaves exactly one trigger LIMIT_STAGES later, and nothing else does
  trigger_made_p :
  assert property (i_rst_n && i_decision_valid |-> ##LIMIT_STAGES o_trigger_valid)
  else $error("oph_formal_limit: decision without its trigger");

  trigger_source_p :
  assert property (o_trigger_valid |-> $past(i_decision_valid, LIMIT_STAGES))
  else $error("oph_formal_limit: trigger without a decision");

  // The levels follow the specification's buckets
  level_p :
  assert property (o_level == ref_level_r)
  else $error("oph_formal_limit: levels %p, the specification's %p", o_level, ref_level_r);

  // Limited exactly when it passed and its enabled bucket was empty, with pass and code 0
  limited_p :
  assert property (o_trigger_valid |-> o_trigger.limited == limited_r)
  else $error("oph_formal_limit: limited %0d, expected %0d", o_trigger.limited, limited_r);

  verdict_p :
  assert property (o_trigger_valid |-> o_trigger.pass == (decision_r.pass && !limited_r)
                   && o_trigger.code == (limited_r ? '0 : decision_r.code))
  else $error("oph_formal_limit: pass %0d code %0d", o_trigger.pass, o_trigger.code);

  count_p :
  assert property (o_count_limited == count_r)
  else $error("oph_formal_limit: limited count %b, expected %b", o_count_limited, count_r);

  // Every other field unchanged
  fields_p :
  assert property (o_trigger_valid |-> kept_fields(o_trigger) == kept_fields(decision_r))
  else $error("oph_formal_limit: trigger field changed");

  // Unit state against the reference
  state_match_p :
  assert property (state_match)
  else $error("oph_formal_limit: unit state apart from the reference buckets");
`endif

endmodule
