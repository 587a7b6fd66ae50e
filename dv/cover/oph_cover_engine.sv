// Engine event and parity cover points

module oph_cover_engine
  import oph_pkg::*;
(
  input logic                            i_clk,
  input logic                            i_rst_n,
  input logic                            i_stage_we,
  input logic    [           BEAT_W-1:0] i_stage_beat,
  input logic    [FEATURES_PER_BEAT-1:0] i_stage_invalid,
  input logic                            i_start,
  input logic                            i_perr_valid,
  input memory_t                         i_perr_memory,
  input bank_t                           i_perr_bank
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

  c_parity_node :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_perr_valid && i_perr_memory != memory_t'(MEMORY_LEAF));

  c_parity_leaf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_perr_valid && i_perr_memory == memory_t'(MEMORY_LEAF));

  c_parity_bank1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_perr_valid && i_perr_bank == bank_t'(1));

endmodule

bind oph_engine oph_cover_engine u_cover (
  .i_clk          (i_clk),
  .i_rst_n        (i_rst_n),
  .i_stage_we     (i_stage_we),
  .i_stage_beat   (i_stage_beat),
  .i_stage_invalid(i_stage_invalid),
  .i_start        (i_start),
  .i_perr_valid   (o_perr_valid),
  .i_perr_memory  (o_perr.memory),
  .i_perr_bank    (o_perr.bank)
);
