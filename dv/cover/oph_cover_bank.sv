// Model bank and swap cover points

module oph_cover_bank
  import oph_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input logic                    i_swap_done,
  input logic                    i_arm,
  input logic                    i_arm_ok,
  input logic                    i_other_valid,
  input logic                    i_other_ue,
  input logic                    i_other_ue_fenced,
  input logic                    i_half_rate,
  input logic                    i_seq_write,
  input logic                    i_armed,
  input logic                    i_accept,
  input logic                    i_load_busy,
  input logic                    i_load_request,
  input logic  [NUM_ENGINES-1:0] i_start,
  input bank_t                   i_start_bank
);

  logic [NUM_ENGINES-1:0] bank1_start;

  assign bank1_start = i_start & {NUM_ENGINES{i_start_bank == bank_t'(1)}};

  // Swaps and refused requests
  c_swap_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_done);

  c_arm_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm && !i_arm_ok);

  // An arm to a valid bank marked with an uncorrectable error
  c_arm_bank_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm && i_other_valid && i_other_ue);

  // An arm taken although a fenced engine marks the bank, and a swap at half rate
  c_arm_fenced_ue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_ok && i_other_ue_fenced);

  c_swap_half_rate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_done && i_half_rate);

  c_seq_write_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_write && i_armed);

  // Events accepted while a background load runs
  c_background_traffic :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_accept && i_load_busy && !i_load_request);

  // Events of bank 1, one label per engine
  c_bank1_engine0 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bank1_start[0]);

  c_bank1_engine1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bank1_start[1]);

endmodule

bind oph_ingest oph_cover_bank u_cover_bank (
  .i_clk         (i_clk),
  .i_rst_n       (i_rst_n),
  .i_swap_done   (o_swap_done),
  .i_arm         (arm_r),
  .i_arm_ok      (arm_ok),
  .i_other_valid (i_bank_valid[other_bank]),
  .i_other_ue    (bank_ue_in_service[other_bank]),
  .i_other_ue_fenced((fenced_r[0] && i_engine_bank_ue[0][other_bank]) ||
                     (fenced_r[1] && i_engine_bank_ue[1][other_bank])),
  .i_half_rate   (half_rate),
  .i_seq_write   (seq_write_r),
  .i_armed       (armed_r),
  .i_accept      (accept),
  .i_load_busy   (i_load_busy),
  .i_load_request(i_load_request),
  .i_start       (o_start[0]),
  .i_start_bank  (o_start_bank)
);
