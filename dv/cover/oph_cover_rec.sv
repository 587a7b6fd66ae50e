// Record FIFO cover points

module oph_cover_rec
  import oph_pkg::*;
#(
  parameter int FILL_W = 8
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input logic              i_drop,
  input logic [FILL_W-1:0] i_reserved,
  input logic              i_rec_tvalid,
  input logic              i_rec_tready
);

  localparam int FULL_BEATS = RECORD_FIFO_RECORDS * RECORD_BEATS;

  logic no_room;

  assign no_room = int'(i_reserved) + RECORD_BEATS > RECORD_FIFO_BEATS;

  c_fifo_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(i_reserved) >= FULL_BEATS && i_rec_tvalid && !i_rec_tready);

  c_drop_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop && no_room);

endmodule

bind oph_rec oph_cover_rec #(
  .FILL_W($bits(reserved_r))
) u_cover (
  .i_clk       (i_clk),
  .i_rst_n     (i_rst_n),
  .i_drop      (drop),
  .i_reserved  (reserved_r),
  .i_rec_tvalid(o_rec_tvalid),
  .i_rec_tready(i_rec_tready)
);
