// Event outcome and counter clear cover points

module oph_cover_csr
  import oph_pkg::*;
#(
  parameter int NUM_COUNTERS = 7
) (
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_count_accepted,
  input logic                    i_count_overrun,
  input logic                    i_count_rejected,
  input logic                    i_count_framing,
  input logic                    i_count_rec_dropped,
  input logic [NUM_COUNTERS-1:0] i_count_clear,
  input logic [     NUM_IRQ-1:0] i_irq_set,
  input logic [     NUM_IRQ-1:0] i_irq_clear,
  input logic [ NUM_ENGINES-1:0] i_perr_valid,
  input logic                    i_perr_clear,
  input logic                    i_write_ready,
  input logic                    i_write_held,
  input logic                    i_swap_may_come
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

  // Parity log races
  c_perr_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) &i_perr_valid);

  c_perr_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) |i_perr_valid && i_perr_clear);

  // Decision register writes held by their bank's events
  c_write_held :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_write_ready && i_write_held);

  c_write_held_swap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_ready && i_write_held && i_swap_may_come);

endmodule

bind oph_csr oph_cover_csr #(
  .NUM_COUNTERS(NUM_COUNTERS)
) u_cover (
  .i_clk              (i_clk),
  .i_rst_n            (i_rst_n),
  .i_count_accepted   (i_count_accepted),
  .i_count_overrun    (i_count_overrun),
  .i_count_rejected   (i_count_rejected),
  .i_count_framing    (i_count_framing),
  .i_count_rec_dropped(i_count_rec_dropped),
  .i_count_clear      (count_clear),
  .i_irq_set          (irq_set),
  .i_irq_clear        (irq_clear),
  .i_perr_valid       (i_perr_valid),
  .i_perr_clear       (perr_clear),
  .i_write_ready      (aw_full_r && w_full_r && !bvalid_r),
  .i_write_held       (write_held),
  .i_swap_may_come    (swap_may_come)
);
