// Register block cover points

module oph_cover_csr
  import oph_pkg::*;
#(
  parameter int NUM_COUNTERS = 10,
  parameter int NUM_CAUSES   = 12
) (
  input logic                             i_clk,
  input logic                             i_rst_n,
  input logic                             i_count_accepted,
  input logic                             i_count_overrun,
  input logic                             i_count_rejected,
  input logic                             i_count_framing,
  input logic                             i_count_rec_dropped,
  input logic          [NUM_COUNTERS-1:0] i_count_clear,
  input logic          [  NUM_CAUSES-1:0] i_irq_set,
  input logic          [  NUM_CAUSES-1:0] i_irq_clear,
  input logic          [ NUM_ENGINES-1:0] i_ue_valid,
  input logic                             i_ue_clear,
  input logic          [ NUM_ENGINES-1:0] i_ce_valid,
  input logic          [ NUM_ENGINES-1:0] i_scrub_report_valid,
  input logic          [ NUM_ENGINES-1:0] i_scrub_logged,
  input logic          [   NUM_BANKS-1:0] i_bank_ue,
  input logic          [   NUM_BANKS-1:0] i_load_claim,
  input logic                             i_inject_go,
  input logic                             i_inject_pending,
  input logic                             i_inject_ok,
  input logic          [ NUM_ENGINES-1:0] i_inject_done,
  input logic          [ NUM_ENGINES-1:0] i_inject_aborted,
  input logic                             i_write_ready,
  input logic                             i_write_held,
  input logic                             i_swap_may_come,
  input logic                             i_fence_ctrl_write,
  input logic                             i_fence_byte_0,
  input logic                             i_fence_refused,
  input logic                             i_fence_refused_clear,
  input logic                             i_hist_write_pending,
  input logic                             i_hist_write_hold,
  input logic                             i_hist_waiting,
  input logic                             i_hist_read_valid,
  input logic          [ NUM_BUCKETS-1:0] i_period_write,
  input limit_period_t [ NUM_BUCKETS-1:0] i_period,
  input logic                             i_ch2_ctrl_select,
  input logic          [             3:0] i_ch2_strobe,
  input logic          [      BEAT_W-1:0] i_ch2_beat_written,
  input logic          [   CH2_ENTRY_W:0] i_ch2_expired
);

  // Counter table indices
  localparam int COUNT_ACCEPTED = 0;
  localparam int COUNT_OVERRUN = 1;
  localparam int COUNT_REJECTED = 2;
  localparam int COUNT_FRAMING = 3;
  localparam int COUNT_REC_DROPPED = 5;

  // Outcomes
  c_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_accepted);

  c_overrun :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_overrun);

  c_rejected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_rejected);

  c_framing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_framing);

  // Outcomes in the cycle of their counter clear
  c_accepted_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_count_accepted && i_count_clear[COUNT_ACCEPTED]);

  c_overrun_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_count_overrun && i_count_clear[COUNT_OVERRUN]);

  c_rejected_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_count_rejected && i_count_clear[COUNT_REJECTED]);

  c_framing_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_count_framing && i_count_clear[COUNT_FRAMING]);

  c_rec_dropped_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_count_rec_dropped && i_count_clear[COUNT_REC_DROPPED]);

  // Interrupt cause set in the cycle of its clear
  c_irq_set_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_irq_set & i_irq_clear));

  // Uncorrectable log races
  c_ue_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_ue_valid);

  c_ue_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_ue_valid && i_ue_clear);

  // Corrected and scrub logs
  c_ce_report :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_ce_valid);

  c_scrub_report :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_scrub_logged);

  // A scrub UE of a bank already marked is counted only
  c_scrub_ue_repeat :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(i_scrub_report_valid & ~i_scrub_logged));

  // A load claims a bank marked with an uncorrectable error
  c_bank_ue_claim :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_bank_ue & i_load_claim));

  // Injection requests and their ends
  c_inject_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inject_go && !i_inject_pending && !i_inject_ok);

  c_inject_go_pending :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_inject_go && i_inject_pending);

  c_inject_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_inject_done);

  c_inject_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_inject_aborted);

  // Decision register writes held by their bank's events
  c_write_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write_ready && i_write_held);

  c_write_held_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_ready && i_write_held && i_swap_may_come);

  // FENCE_CTRL writes with and without a request
  c_fence_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_ctrl_write && i_fence_byte_0);

  c_fence_auto_only :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_ctrl_write && !i_fence_byte_0);

  // A refused fence in the cycle its flag is cleared
  c_fence_refused_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fence_refused && i_fence_refused_clear);

  // Histogram writes held by the unit, and reads waiting for its answer
  c_hist_write_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hist_write_pending && i_hist_write_hold);

  c_hist_read_waiting :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_hist_waiting && !i_hist_read_valid);

  // A period rewritten with its own value, which still restarts the bucket's count
  limit_period_t [NUM_BUCKETS-1:0] period_r;

  always_ff @(posedge i_clk) begin
    period_r <= i_period;
  end

  c_limit_period_rewrite :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_period_write && i_period == period_r);

  // A BEAT of 7 stored as 6
  localparam int BEAT_BYTE = oph_csr_pkg::field_byte(oph_csr_pkg::CH2_CTRL_BEAT);

  c_ch2_beat_clamped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ch2_ctrl_select && i_ch2_strobe[BEAT_BYTE] &&
    i_ch2_beat_written > oph_csr_pkg::CH2_BEAT_LAST);

  // Several records expiring in one cycle
  c_ch2_expired_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ch2_expired > 1);

endmodule

bind oph_csr oph_cover_csr #(
  .NUM_COUNTERS(oph_csr_pkg::NUM_COUNTERS),
  .NUM_CAUSES  (oph_pkg::NUM_IRQ)
) u_cover (
  .i_clk                (i_clk),
  .i_rst_n              (i_rst_n),
  .i_count_accepted     (i_count_accepted),
  .i_count_overrun      (i_count_overrun),
  .i_count_rejected     (i_count_rejected),
  .i_count_framing      (i_count_framing),
  .i_count_rec_dropped  (i_count_rec_dropped),
  .i_count_clear        (u_counters.count_clear),
  .i_irq_set            (u_logs.irq_set),
  .i_irq_clear          (u_logs.irq_clear),
  .i_ue_valid           (i_ue_valid),
  .i_ue_clear           (u_logs.ue_clear),
  .i_ce_valid           (i_ce_valid),
  .i_scrub_report_valid (i_scrub_report_valid),
  .i_scrub_logged       (u_logs.scrub_valid),
  .i_bank_ue            (u_logs.bank_ue_any),
  .i_load_claim         (i_load_claim),
  .i_inject_go          (u_scrub.go),
  .i_inject_pending     (u_scrub.pending),
  .i_inject_ok          (u_scrub.request_ok),
  .i_inject_done        (i_inject_done),
  .i_inject_aborted     (i_inject_aborted),
  .i_write_ready        (u_bus.aw_full_r && u_bus.w_full_r && !u_bus.bvalid_r),
  .i_write_held         (decision_held),
  .i_swap_may_come      (i_swap_may_come),
  .i_fence_ctrl_write   (u_control.select_fence_ctrl),
  .i_fence_byte_0       (write_strobe[oph_csr_pkg::GROUP_CONTROL][0]),
  .i_fence_refused      (i_fence_refused),
  .i_fence_refused_clear(u_control.fence_refused_clear),
  .i_hist_write_pending (hist_write_pending),
  .i_hist_write_hold    (i_hist_write_hold),
  .i_hist_waiting       (u_bus.hist_wait_r),
  .i_hist_read_valid    (i_hist_read_valid),
  .i_period_write       (o_limit_period_write),
  .i_period             (o_limit_period),
  .i_ch2_ctrl_select    (u_ch2.select_ctrl),
  .i_ch2_strobe         (u_ch2.i_write_strobe),
  .i_ch2_beat_written   (u_ch2.beat_written),
  .i_ch2_expired        (i_count_ch2_expired)
);
