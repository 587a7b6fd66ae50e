// Ingest traffic cover points

module oph_cover_ingest
  import oph_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_feat_tvalid,
  input logic i_load_request,
  input logic i_closed
);

  localparam int FULL_RATE_BEATS = 2 * BEATS_PER_EVENT;

  // Two events back to back at full rate, then reset
  c_reset_full_rate :
  cover property (@(posedge i_clk) (i_rst_n && i_feat_tvalid) [* FULL_RATE_BEATS] ##1 !i_rst_n);

  // Beats arriving as a load closes the ingest
  c_load_request_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_load_request && !i_closed && i_feat_tvalid);

endmodule

bind oph_ingest oph_cover_ingest u_cover (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_feat_tvalid (i_feat_tvalid),
  .i_load_request(i_load_request),
  .i_closed      (o_closed)
);
