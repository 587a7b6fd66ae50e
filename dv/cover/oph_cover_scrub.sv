// Scrubber cover points

module oph_cover_scrub
  import oph_pkg::*;
(
  input logic                           i_clk,
  input logic                           i_rst_n,
  input logic           [NUM_BANKS-1:0] i_result_live,
  input scrub_finding_t [NUM_BANKS-1:0] i_finding,
  input logic           [NUM_BANKS-1:0] i_read_in_flight,
  input logic           [NUM_BANKS-1:0] i_load_claim,
  input logic           [NUM_BANKS-1:0] i_flush,
  input logic           [NUM_BANKS-1:0] i_released_nxt,
  input logic           [NUM_BANKS-1:0] i_released_r,
  input logic                           i_inject_pending,
  input logic                           i_inject_reading,
  input logic                           i_inject_ram_busy,
  input logic                           i_inject_writeback_busy,
  input logic                           i_inject_claimed,
  input logic                           i_inject_cancel,
  input logic                           i_inject_abort,
  input logic                           i_inject_done,
  input logic                           i_inject_refused
);

  logic [NUM_BANKS-1:0] finding_any;
  logic [NUM_BANKS-1:0] read_clean;
  logic [NUM_BANKS-1:0] read_ce;
  logic [NUM_BANKS-1:0] read_ue;
  logic [NUM_BANKS-1:0] claim_finding;

  // Sort each returning read by its finding
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      finding_any[b] = i_finding[b].corrected || i_finding[b].uncorrectable;
      read_clean[b] = i_result_live[b] && !finding_any[b];
      read_ce[b] = i_result_live[b] && i_finding[b].corrected;
      read_ue[b] = i_result_live[b] && i_finding[b].uncorrectable;
      claim_finding[b] = finding_any[b] && !i_result_live[b];
    end
  end

  // Sweep reads
  c_read_clean :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |read_clean);

  c_read_ce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |read_ce);

  c_read_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |read_ue);

  // Hand-over to a load
  c_claim_reads :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_load_claim & i_read_in_flight));

  c_claim_finding :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |claim_finding);

  c_flush :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_flush);

  c_release :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |(i_released_nxt & ~i_released_r));

  // Injection outcomes
  c_inject_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_inject_done);

  c_inject_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_inject_refused);

  c_inject_cancelled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_inject_abort && i_inject_cancel);

  c_inject_claimed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inject_abort && !i_inject_cancel && i_inject_claimed);

  c_inject_ram_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inject_pending && !i_inject_abort && i_inject_ram_busy);

  c_inject_writeback_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_inject_reading && !i_inject_abort && i_inject_writeback_busy);

endmodule

bind oph_scrub oph_cover_scrub u_cover (
  .i_clk                  (i_clk),
  .i_rst_n                (i_rst_n),
  .i_result_live          (result_live),
  .i_finding              (i_finding),
  .i_read_in_flight       ({|history_live_r[1], |history_live_r[0]}),
  .i_load_claim           (i_load_claim),
  .i_flush                (flush),
  .i_released_nxt         (released_nxt),
  .i_released_r           (released_r),
  .i_inject_pending       (inject_state_r != INJECT_IDLE),
  .i_inject_reading       (inject_state_r == INJECT_READ),
  .i_inject_ram_busy      (i_walk_busy[inject_bank][inject_r.memory]),
  .i_inject_writeback_busy(i_writeback_busy[inject_bank]),
  .i_inject_claimed       (i_load_claim[inject_bank]),
  .i_inject_cancel        (i_inject_cancel),
  .i_inject_abort         (inject_abort),
  .i_inject_done          (o_inject_done),
  .i_inject_refused       (o_inject_refused)
);
