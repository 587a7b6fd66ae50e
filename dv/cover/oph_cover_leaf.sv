// Leaf decode and write-back cover points

module oph_cover_leaf
  import oph_pkg::*;
(
  input logic                        i_clk,
  input logic                        i_rst_n,
  input logic        [NUM_BANKS-1:0] i_scrub_ce,
  input logic        [NUM_BANKS-1:0] i_push,
  input logic        [NUM_BANKS-1:0] i_queued,
  input logic        [NUM_BANKS-1:0] i_writeback_grant,
  input logic        [NUM_BANKS-1:0] i_walk,
  input logic        [NUM_BANKS-1:0] i_flush,
  input logic                        i_read_next,
  input ecc_status_e                 i_status
);

  // The leaf decodes its word three cycles after its read request
  localparam int DECODE_DELAY = 3;

  logic [DECODE_DELAY-1:0] read_r;

  // Follow each leaf read to its decode stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= '0;
    end else begin
      read_r <= {read_r[DECODE_DELAY-2:0], i_read_next};
    end
  end

  // Walk reads whose word the leaf's decoder finds with a UE or a CE
  c_walk_ue_leaf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    read_r[DECODE_DELAY-1] && i_status == ECC_UNCORRECTABLE);

  c_walk_ce_leaf :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    read_r[DECODE_DELAY-1] && i_status == ECC_CORRECTED);

  // Leaf words found with a CE by a sweep read, and their write-backs
  c_leaf_ce_queued :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_scrub_ce & i_push));

  c_leaf_ce_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_scrub_ce & ~i_push));

  c_leaf_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_writeback_grant);

  c_leaf_writeback_walk :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_queued & i_walk));

  c_leaf_flush_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_flush & i_queued));

endmodule

bind oph_leaf oph_cover_leaf u_cover (
  .i_clk(i_clk),
  .i_rst_n(i_rst_n),
  .i_scrub_ce({
    gen_bank[1].sweep2_r && gen_bank[1].scrub_status == ECC_CORRECTED,
    gen_bank[0].sweep2_r && gen_bank[0].scrub_status == ECC_CORRECTED
  }),
  .i_push({gen_bank[1].push, gen_bank[0].push}),
  .i_queued({gen_bank[1].queued, gen_bank[0].queued}),
  .i_writeback_grant({gen_bank[1].writeback_grant, gen_bank[0].writeback_grant}),
  .i_walk({gen_bank[1].walk_here, gen_bank[0].walk_here}),
  .i_flush({gen_bank[1].flush, gen_bank[0].flush}),
  .i_read_next(i_read_next),
  .i_status(status)
);
