// Node decode, compare and write-back cover points

module oph_cover_lane
  import oph_pkg::*;
(
  input logic                                         i_clk,
  input logic                                         i_rst_n,
  input logic        [    DEPTH-1:0]                  i_read_next,
  input feature_t    [    DEPTH-1:0]                  i_feature,
  input logic signed [    DEPTH-1:0][THRESHOLD_W-1:0] i_threshold,
  input ecc_status_e [    DEPTH-1:0]                  i_status,
  input logic        [NUM_BANKS-1:0]                  i_scrub_ce,
  input logic        [NUM_BANKS-1:0]                  i_push,
  input logic        [NUM_BANKS-1:0]                  i_writeback_ready,
  input logic        [NUM_BANKS-1:0]                  i_writeback_grant,
  input logic        [NUM_BANKS-1:0]                  i_flush,
  input logic        [NUM_BANKS-1:0]                  i_queued
);

  // A level decodes its word three cycles after its read request, and compares its feature
  // with the threshold five cycles after it
  localparam int DECODE_DELAY = 3;
  localparam int COMPARE_DELAY = LEVEL_STAGES;

  logic [DEPTH-1:0] read_r  [COMPARE_DELAY];
  logic [DEPTH-1:0] equal;
  logic [DEPTH-1:0] walk_ue;
  logic [DEPTH-1:0] walk_ce;

  // Follow each level read to its compare stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < COMPARE_DELAY; i++) read_r[i] <= '0;
    end else begin
      read_r[0] <= i_read_next;
      for (int i = 1; i < COMPARE_DELAY; i++) read_r[i] <= read_r[i-1];
    end
  end

  // Flag a valid feature equal to the node threshold
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      equal[k] = read_r[COMPARE_DELAY-1][k] && !i_feature[k].invalid &&
        i_feature[k].value == i_threshold[k];
    end
  end

  c_feature_equal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |equal);

  // Flag a walk read whose word the level's decoder finds with a UE or a CE
  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      walk_ue[k] = read_r[DECODE_DELAY-1][k] && i_status[k] == ECC_UNCORRECTABLE;
      walk_ce[k] = read_r[DECODE_DELAY-1][k] && i_status[k] == ECC_CORRECTED;
    end
  end

  c_walk_ue_level0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ue[0]);

  c_walk_ue_level1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ue[1]);

  c_walk_ue_level2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ue[2]);

  c_walk_ue_level3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ue[3]);

  c_walk_ue_level4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ue[4]);

  c_walk_ue_level5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ue[5]);

  c_walk_ue_level6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ue[6]);

  c_walk_ce_level0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ce[0]);

  c_walk_ce_level1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ce[1]);

  c_walk_ce_level2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ce[2]);

  c_walk_ce_level3 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ce[3]);

  c_walk_ce_level4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ce[4]);

  c_walk_ce_level5 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ce[5]);

  c_walk_ce_level6 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) walk_ce[6]);

  // Node words found with a CE by a sweep read, and their write-backs
  c_node_ce_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_scrub_ce & i_push));

  c_node_ce_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_scrub_ce & ~i_push));

  c_node_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_writeback_grant);

  c_node_writeback_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(i_writeback_ready & ~i_writeback_grant));

  c_node_flush_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_flush & i_queued));

endmodule

bind oph_lane oph_cover_lane u_cover (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_read_next(i_read_next),
  .i_feature(i_feature),
  .i_status({
    gen_level[6].status,
    gen_level[5].status,
    gen_level[4].status,
    gen_level[3].status,
    gen_level[2].status,
    gen_level[1].status,
    gen_level[0].status
  }),
  .i_threshold({
    gen_level[6].threshold4_r,
    gen_level[5].threshold4_r,
    gen_level[4].threshold4_r,
    gen_level[3].threshold4_r,
    gen_level[2].threshold4_r,
    gen_level[1].threshold4_r,
    gen_level[0].threshold4_r
  }),
  .i_scrub_ce({
    gen_scrub[1].sweep2_r && gen_scrub[1].status == ECC_CORRECTED,
    gen_scrub[0].sweep2_r && gen_scrub[0].status == ECC_CORRECTED
  }),
  .i_push({gen_scrub[1].push, gen_scrub[0].push}),
  .i_writeback_ready(writeback_ready),
  .i_writeback_grant({|writeback_grant[1], |writeback_grant[0]}),
  .i_flush({gen_scrub[1].flush, gen_scrub[0].flush}),
  .i_queued({gen_scrub[1].queued, gen_scrub[0].queued})
);
