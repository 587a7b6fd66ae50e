// FIFO proof wrapper

module oph_formal_fifo #(
  parameter int DEPTH = 4,
  parameter int WIDTH = 4
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_flush,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  input  logic             i_pop,
  input  logic             i_watch,
  output logic             o_empty,
  output logic             o_full
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  // Copies of the read pointer that the FIFO keeps past 16 bits of width
  localparam int SELECT_SLICE = 16;
  localparam int SELECT_COPIES = (WIDTH + SELECT_SLICE - 1) / SELECT_SLICE;

  logic [WIDTH-1:0] data;
  logic push;
  logic pop;

  oph_fifo #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_fifo (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_flush(i_flush),
    .i_push (i_push),
    .i_data (i_data),
    .i_pop  (i_pop),
    .o_data (data),
    .o_empty(o_empty),
    .o_full (o_full)
  );

  assign push = i_push && !o_full && !i_flush;
  assign pop  = i_pop && !o_empty && !i_flush;

  // Count entries as an ideal queue would, none after a flush
  logic [COUNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Follow one watched entry and the entries ahead of it
  logic watch_armed_r;
  logic [WIDTH-1:0] watch_data_r;
  logic [COUNT_W-1:0] watch_ahead_r;
  logic watch_start;
  logic watch_leave;

  assign watch_start = push && i_watch && !watch_armed_r;
  assign watch_leave = watch_armed_r && pop && (watch_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      watch_armed_r <= 1'b0;
      watch_ahead_r <= '0;
    end else if (watch_start) begin
      watch_armed_r <= 1'b1;
      watch_ahead_r <= count_r - COUNT_W'(pop);
    end else if (watch_leave) begin
      watch_armed_r <= 1'b0;
    end else if (watch_armed_r && pop) begin
      watch_ahead_r <= watch_ahead_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (watch_start) begin
      watch_data_r <= i_data;
    end
  end

  // Locate the watched entry in the storage
  logic [  ADDR_W:0] watch_sum;
  logic [ADDR_W-1:0] watch_addr;
  logic [ WIDTH-1:0] watch_stored;
  logic [  ADDR_W:0] write_sum;
  logic [ADDR_W-1:0] write_expected;

  assign watch_sum = (ADDR_W + 1)'(u_fifo.read_addr_r) + (ADDR_W + 1)'(watch_ahead_r);
  assign watch_addr = (watch_sum >= (ADDR_W + 1)'(DEPTH)) ?
      ADDR_W'(watch_sum - (ADDR_W + 1)'(DEPTH)) : ADDR_W'(watch_sum);
  assign watch_stored = u_fifo.u_formal_view.flat[watch_addr*WIDTH+:WIDTH];
  assign write_sum = (ADDR_W + 1)'(u_fifo.read_addr_r) + (ADDR_W + 1)'(count_r);
  assign write_expected = (write_sum >= (ADDR_W + 1)'(DEPTH)) ?
      ADDR_W'(write_sum - (ADDR_W + 1)'(DEPTH)) : ADDR_W'(write_sum);

`ifdef FORMAL
  // Start in reset
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // Environment, as in the merge
  push_room_m :
  assume property (@(posedge i_clk) !i_rst_n || !(i_push && o_full));

  pop_data_m :
  assume property (@(posedge i_clk) !i_rst_n || !(i_pop && o_empty));

  // Order and data of the watched entry
  watch_order_p :
  assert property (@(posedge i_clk) !i_rst_n || !watch_leave || data == watch_data_r);

  watch_inside_p :
  assert property (@(posedge i_clk) !i_rst_n || !watch_armed_r || watch_ahead_r < count_r);

  // Flags of an ideal queue
  empty_p :
  assert property (@(posedge i_clk) !i_rst_n || o_empty == (count_r == '0));

  full_p :
  assert property (@(posedge i_clk) !i_rst_n || o_full == (count_r == COUNT_W'(DEPTH)));

  // Strengthen the induction
  count_match_p :
  assert property (@(posedge i_clk) !i_rst_n || u_fifo.count_r == count_r);

  pointer_match_p :
  assert property (@(posedge i_clk) !i_rst_n || u_fifo.write_addr_r == write_expected);

  watch_stored_p :
  assert property (@(posedge i_clk) !i_rst_n || !watch_armed_r || watch_stored == watch_data_r);

  read_range_p :
  assert property (@(posedge i_clk) !i_rst_n || 32'(u_fifo.read_addr_r) < DEPTH);

  count_range_p :
  assert property (@(posedge i_clk) !i_rst_n || 32'(count_r) <= DEPTH);

  // Tie the head word's select copies to the read pointer on a wide FIFO
  if (SELECT_COPIES > 1 && DEPTH > 1) begin : gen_select
    select_copies_p :
    assert property (@(posedge i_clk) !i_rst_n ||
                     u_fifo.gen_head.u_head.select_r == {SELECT_COPIES{u_fifo.read_addr_r}});
  end

  // A flush leaves the queue empty with its pointers at the start
  logic flush_r = 1'b0;

  always_ff @(posedge i_clk) begin
    flush_r <= i_rst_n && i_flush;
  end

  flush_p :
  assert property (@(posedge i_clk) !i_rst_n || !flush_r ||
                   (o_empty && u_fifo.write_addr_r == '0 && u_fifo.read_addr_r == '0));

  // Reachability of the checked events
  watch_leave_c :
  cover property (@(posedge i_clk) i_rst_n && watch_leave && count_r == COUNT_W'(DEPTH));

  flush_full_c :
  cover property (@(posedge i_clk) i_rst_n && i_flush && i_push && count_r == COUNT_W'(DEPTH - 1));
`else
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Environment, as in the merge
  push_room_m :
  assume property (i_push |-> !o_full);

  pop_data_m :
  assume property (i_pop |-> !o_empty);

  // Order and data of the watched entry
  watch_order_p :
  assert property (watch_leave |-> data == watch_data_r)
  else
    $error(
        "oph_formal_fifo: watched entry left with %h, pushed %h",
        $sampled(
            data
        ),
        $sampled(
            watch_data_r
        )
    );

  watch_inside_p :
  assert property (watch_armed_r |-> watch_ahead_r < count_r)
  else $error("oph_formal_fifo: watched entry lost, %0d ahead of %0d", watch_ahead_r, count_r);

  watch_kept_p :
  assert property (i_rst_n && (watch_armed_r && !watch_leave && !i_flush) |=> watch_armed_r)
  else $error("oph_formal_fifo: watched entry left out of turn");

  // Flags of an ideal queue
  empty_p :
  assert property (i_rst_n && (push && !pop) |=> !o_empty)
  else $error("oph_formal_fifo: empty after a push");

  flush_p :
  assert property (i_rst_n && i_flush |=> o_empty)
  else $error("oph_formal_fifo: entries kept over a flush");

  flags_p :
  assert property (o_empty == (count_r == '0) && o_full == (count_r == COUNT_W'(DEPTH)))
  else $error("oph_formal_fifo: flags disagree with count %0d", count_r);

  count_match_p :
  assert property (u_fifo.count_r == count_r)
  else $error("oph_formal_fifo: count %0d, expected %0d", u_fifo.count_r, count_r);
`endif

endmodule
