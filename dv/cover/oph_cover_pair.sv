// Second channel cover points

module oph_cover_pair
  import oph_pkg::*;
#(
  parameter int NUM_ENTRIES = CH2_ENTRIES
) (
  input logic                                   i_clk,
  input logic                                   i_rst_n,
  input logic                                   i_enable,
  input logic                                   i_full,
  input logic                                   i_first_take,
  input logic                                   i_first_drop,
  input logic                                   i_first_framing,
  input logic                                   i_second_drop,
  input logic                                   i_second_framing,
  input logic                                   i_count_matched,
  input logic                                   i_count_discarded,
  input logic [NUM_ENTRIES-1:0]                 i_expire,
  input logic [NUM_ENTRIES-1:0]                 i_aged,
  input logic [NUM_ENTRIES-1:0]                 i_due,
  input logic [NUM_ENTRIES-1:0]                 i_pending,
  input logic [NUM_ENTRIES-1:0]                 i_waiting,
  input logic [NUM_ENTRIES-1:0]                 i_candidate,
  input logic [NUM_ENTRIES-1:0]                 i_select,
  input logic                                   i_expiry_held,
  input logic                                   i_compare,
  input logic                                   i_select_stage,
  input logic [   CH2_AXIS_W:0]                 i_low_x,
  input logic [   CH2_AXIS_W:0]                 i_high_x,
  input logic [   CH2_AXIS_W:0]                 i_low_y,
  input logic [   CH2_AXIS_W:0]                 i_high_y,
  input logic [NUM_ENTRIES-1:0][CH2_AXIS_W-1:0] i_entry_x,
  input logic [NUM_ENTRIES-1:0][CH2_AXIS_W-1:0] i_entry_y
);

  localparam logic [CH2_AXIS_W:0] TOP = {1'b0, {CH2_AXIS_W{1'b1}}};

  typedef logic [NUM_ENTRIES-1:0] entry_mask_t;

  // Edges of one axis among the waiting records of a compare: a record on a bound, one past
  // it, on a bound at 0 or at the top, and a window reaching below 0 or above the top
  typedef struct packed {
    logic on_low;
    logic past_low;
    logic on_high;
    logic past_high;
    logic on_zero;
    logic on_top;
    logic below_zero;
    logic above_top;
  } edges_t;

  function automatic edges_t axis_edges(
    input entry_mask_t waiting, input logic [NUM_ENTRIES-1:0][CH2_AXIS_W-1:0] values,
    input logic [CH2_AXIS_W:0] low, input logic [CH2_AXIS_W:0] high);
    edges_t edges;
    edges = '0;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      logic [CH2_AXIS_W:0] value;
      value = {1'b0, values[i]};
      if (waiting[i]) begin
        edges.on_low |= !low[CH2_AXIS_W] && value == low;
        edges.past_low |= !low[CH2_AXIS_W] && value + 1'b1 == low;
        edges.on_high |= !high[CH2_AXIS_W] && value == high;
        edges.past_high |= !high[CH2_AXIS_W] && value == high + 1'b1;
        edges.on_zero |= low == '0 && value == '0;
        edges.on_top |= high == TOP && value == TOP;
        edges.below_zero |= low[CH2_AXIS_W] && value <= high;
        edges.above_top |= high > TOP && value >= low;
      end
    end
    return edges;
  endfunction

  edges_t edges_x;
  edges_t edges_y;
  entry_mask_t lowest_candidate;
  logic several_expire;
  logic several_candidates;

  assign edges_x = axis_edges(i_waiting, i_entry_x, i_low_x, i_high_x);
  assign edges_y = axis_edges(i_waiting, i_entry_y, i_low_y, i_high_y);
  assign lowest_candidate = i_candidate & ~(i_candidate - 1'b1);
  assign several_expire = (i_expire & (i_expire - 1'b1)) != '0;
  assign several_candidates = $countones(i_candidate) >= 3;

  // Each way a record ends
  c_end_matched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_matched);

  c_end_discarded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_count_discarded);

  c_end_expired_age :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_enable && (i_expire & i_aged) != '0);

  c_end_expired_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable && i_expire != '0);

  c_end_expired_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) several_expire);

  c_end_dropped_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first_drop && !i_enable);

  c_end_dropped_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first_drop && i_enable && i_full);

  c_end_dropped_arriving :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_second_drop);

  c_end_framing_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_first_framing);

  c_end_framing_second :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_second_framing);

  // A full buffer's freed entry taken by the next first beat
  c_place_after_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_first_drop && i_enable && i_full ##1 i_first_take);

  // The oldest of three or more candidates, not in the lowest of their entries
  c_oldest_of_several :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_select_stage && several_candidates && i_select != lowest_candidate);

  // Each window edge in X and Y
  c_window_x_on_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_x.on_low);

  c_window_x_past_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_x.past_low);

  c_window_x_on_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_x.on_high);

  c_window_x_past_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_x.past_high);

  c_window_x_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_x.on_zero);

  c_window_x_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_x.on_top);

  c_window_x_below_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_x.below_zero);

  c_window_x_above_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_x.above_top);

  c_window_y_on_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_y.on_low);

  c_window_y_past_low :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_y.past_low);

  c_window_y_on_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_y.on_high);

  c_window_y_past_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_y.past_high);

  c_window_y_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_y.on_zero);

  c_window_y_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_y.on_top);

  c_window_y_below_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_y.below_zero);

  c_window_y_above_top :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && edges_y.above_top);

  // A match meeting an expiry: a record falls due while the compare runs and expires after it
  c_due_at_compare :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_compare && i_due != '0);

  c_pending_expired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_expiry_held && (i_expire & i_pending) != '0);

  c_pending_selected :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_select_stage && (i_select & (i_pending | i_due)) != '0);

  // A record selected in the cycle it falls due, which would otherwise be its expiry
  c_selected_when_due :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_select_stage && (i_select & i_due & ~i_pending) != '0);

endmodule

bind oph_pair oph_cover_pair #(
  .NUM_ENTRIES(NUM_ENTRIES)
) u_cover (
  .i_clk            (i_clk),
  .i_rst_n          (i_rst_n),
  .i_enable         (i_enable[0]),
  .i_full           (full),
  .i_first_take     (first_take),
  .i_first_drop     (first_drop),
  .i_first_framing  (first_framing),
  .i_second_drop    (second_drop),
  .i_second_framing (second_framing),
  .i_count_matched  (count_matched_r),
  .i_count_discarded(count_discarded_r),
  .i_expire         (expire),
  .i_aged           (aged),
  .i_due            (due),
  .i_pending        (pending_r),
  .i_waiting        (waiting),
  .i_candidate      (candidate_r[0]),
  .i_select         (select),
  .i_expiry_held    (expiry_held),
  .i_compare        (match_r[1]),
  .i_select_stage   (match_r[2]),
  .i_low_x          (window_x_r[0].low),
  .i_high_x         (window_x_r[0].high),
  .i_low_y          (window_y_r[0].low),
  .i_high_y         (window_y_r[0].high),
  .i_entry_x        (entry_x),
  .i_entry_y        (entry_y)
);
