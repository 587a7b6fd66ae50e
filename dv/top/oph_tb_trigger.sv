// Trigger monitor

module oph_tb_trigger
  import oph_pkg::*;
  import oph_tb_top_pkg::*;
#(
  parameter longint EXPECTED_LATENCY = LATENCY
) (
  input  logic     i_clk,
  input  logic     i_rst_n,
  input  longint   i_cycle,
  input  logic     i_trig_valid,
  input  trigger_t i_trig,
  input  logic     i_accept_valid,
  input  longint   i_accept_cycle,
  input  logic     i_accept_maybe,
  input  int       i_accept_tag,
  output logic     o_match_valid,
  output int       o_match_tag,
  output int       o_match_latency,
  output trigger_t o_match_trig,
  output logic     o_drop_valid,
  output int       o_drop_tag
);

  // Accepted events waiting for their trigger
  longint pending_cycle[$];
  bit pending_maybe[$];
  int pending_tag[$];

  int unsigned histogram[int];
  int triggers = 0;
  int unexpected = 0;
  int missing = 0;
  int errors = 0;
  longint last_trigger = -1;
  longint min_spacing = 1 << 30;

  initial begin
    o_match_valid = 1'b0;
    o_drop_valid = 1'b0;
    o_match_tag = 0;
    o_match_latency = 0;
    o_drop_tag = 0;
  end

  function automatic bit idle();
    return pending_cycle.size() == 0;
  endfunction

  always @(posedge i_clk) begin
    o_match_valid <= 1'b0;
    o_drop_valid  <= 1'b0;
    if (!i_rst_n) begin
      pending_cycle.delete();
      pending_maybe.delete();
      pending_tag.delete();
      last_trigger = -1;
    end else begin
      // Event that may have been accepted and had no trigger at its cycle
      if (pending_cycle.size() > 0 && pending_maybe[0]
          && i_cycle > pending_cycle[0] + EXPECTED_LATENCY) begin
        o_drop_valid <= 1'b1;
        o_drop_tag   <= pending_tag[0];
        void'(pending_cycle.pop_front());
        void'(pending_maybe.pop_front());
        void'(pending_tag.pop_front());
      end

      if (i_trig_valid) begin
        triggers++;
        if (last_trigger >= 0 && i_cycle - last_trigger < min_spacing) begin
          min_spacing = i_cycle - last_trigger;
        end
        if (last_trigger >= 0 && i_cycle - last_trigger < longint'(EVENT_SLOT_CYCLES)) begin
          $error("trigger: triggers %0d cycles apart at cycle %0d", i_cycle - last_trigger,
                 i_cycle);
          errors++;
        end
        last_trigger = i_cycle;
        if (pending_cycle.size() == 0) begin
          $error("trigger: unexpected trigger seq %0d at cycle %0d", i_trig.seq, i_cycle);
          unexpected++;
          errors++;
        end else begin
          int latency;
          latency = int'(i_cycle - pending_cycle[0]);
          if (histogram.exists(latency)) histogram[latency]++;
          else histogram[latency] = 1;
          if (latency != EXPECTED_LATENCY) begin
            $error("trigger: seq %0d latency %0d, expected %0d, at cycle %0d", i_trig.seq, latency,
                   EXPECTED_LATENCY, i_cycle);
            errors++;
          end
          o_match_valid <= 1'b1;
          o_match_tag <= pending_tag[0];
          o_match_latency <= latency;
          o_match_trig <= i_trig;
          void'(pending_cycle.pop_front());
          void'(pending_maybe.pop_front());
          void'(pending_tag.pop_front());
        end
      end else if (pending_cycle.size() > 0 && !pending_maybe[0]
                   && i_cycle > pending_cycle[0] + EXPECTED_LATENCY + LATE_LIMIT) begin
        $error("trigger: no trigger for the event whose eighth beat was at cycle %0d",
               pending_cycle[0]);
        missing++;
        errors++;
        o_drop_valid <= 1'b1;
        o_drop_tag   <= pending_tag[0];
        void'(pending_cycle.pop_front());
        void'(pending_maybe.pop_front());
        void'(pending_tag.pop_front());
      end

      // New accepted event from the scoreboard
      if (i_accept_valid) begin
        pending_cycle.push_back(i_accept_cycle);
        pending_maybe.push_back(i_accept_maybe);
        pending_tag.push_back(i_accept_tag);
      end
    end
  end

  // Latency histogram, one bar per latency seen
  task automatic print_histogram();
    int bars;
    bars = 0;
    $display("trigger: latency histogram over %0d triggers", triggers);
    foreach (histogram[latency]) begin
      $display("trigger:   latency %3d cycles: %0d", latency, histogram[latency]);
      bars++;
    end
    if (bars == 0) $display("trigger:   no triggers");
  endtask

  function automatic int bars();
    return histogram.num();
  endfunction

endmodule
