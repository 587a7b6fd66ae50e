// Engine event, walk error and scrub report cover points

module oph_cover_engine
  import oph_pkg::*;
(
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_stage_we,
  input logic    [           BEAT_W-1:0] i_stage_beat,
  input logic    [FEATURES_PER_BEAT-1:0] i_stage_invalid,
  input logic                            i_start,
  input logic                            i_ue_valid,
  input memory_t                         i_ue_memory,
  input bank_t                           i_ue_bank,
  input logic                            i_ce_valid,
  input memory_t                         i_ce_memory,
  input bank_t                           i_ce_bank,
  input logic                            i_result_valid,
  input logic                            i_result_corrected,
  input logic                            i_result_uncorrectable,
  input logic                            i_scrub_report_valid,
  input memory_t                         i_scrub_report_memory,
  input logic                            i_scrub_report_uncorrectable
);

  logic all_invalid_r;
  logic beat_all_invalid;
  logic event_all_invalid;

  // Track whether every feature staged so far is invalid
  assign beat_all_invalid = (&i_stage_invalid) && (i_stage_beat == '0 || all_invalid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      all_invalid_r <= 1'b0;
    end else if (i_stage_we) begin
      all_invalid_r <= beat_all_invalid;
    end
  end

  // Take the last beat into account when the start comes with it
  assign event_all_invalid =
    (i_stage_we && i_stage_beat == BEAT_W'(BEATS_PER_EVENT - 1)) ? beat_all_invalid : all_invalid_r;

  c_all_invalid :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_start && event_all_invalid);

  // Walk reports that reach the logs
  c_ue_node :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ue_valid && i_ue_memory != memory_t'(MEMORY_LEAF));

  c_ue_leaf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ue_valid && i_ue_memory == memory_t'(MEMORY_LEAF));

  c_ce_node :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ce_valid && i_ce_memory != memory_t'(MEMORY_LEAF));

  c_ce_leaf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ce_valid && i_ce_memory == memory_t'(MEMORY_LEAF));

  c_ue_and_ce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ue_valid && i_ce_valid);

  c_ue_bank1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ue_valid && i_ue_bank == bank_t'(1));

  c_ce_bank1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ce_valid && i_ce_bank == bank_t'(1));

  // Event flags
  c_result_both_flags :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result_valid && i_result_corrected && i_result_uncorrectable);

  // Scrub reports
  c_scrub_ce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scrub_report_valid && !i_scrub_report_uncorrectable);

  c_scrub_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scrub_report_valid && i_scrub_report_uncorrectable);

  c_scrub_leaf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_scrub_report_valid && i_scrub_report_memory == memory_t'(MEMORY_LEAF));

endmodule

bind oph_engine oph_cover_engine u_cover (
  .i_clk                       (i_clk),
  .i_rst_n                     (i_rst_n),
  .i_stage_we                  (i_stage_we),
  .i_stage_beat                (i_stage_beat),
  .i_stage_invalid             (i_stage_invalid),
  .i_start                     (i_start[0]),
  .i_ue_valid                  (o_ue_valid),
  .i_ue_memory                 (o_ue.memory),
  .i_ue_bank                   (o_ue.bank),
  .i_ce_valid                  (o_ce_valid),
  .i_ce_memory                 (o_ce.memory),
  .i_ce_bank                   (o_ce.bank),
  .i_result_valid              (o_result_valid),
  .i_result_corrected          (o_result.corrected),
  .i_result_uncorrectable      (o_result.uncorrectable),
  .i_scrub_report_valid        (o_scrub_report_valid),
  .i_scrub_report_memory       (o_scrub_report.memory),
  .i_scrub_report_uncorrectable(o_scrub_report.uncorrectable)
);
