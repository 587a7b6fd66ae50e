// Synchronous FIFO in flops

module oph_fifo #(
  parameter int DEPTH = 16,
  parameter int WIDTH = 8
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_push,
  input  logic [WIDTH-1:0] i_data,
  input  logic             i_pop,
  output logic [WIDTH-1:0] o_data,
  output logic             o_empty,
  output logic             o_full
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  logic [WIDTH-1:0] storage_r[DEPTH];
  logic [ADDR_W-1:0] write_addr_r;
  logic [ADDR_W-1:0] read_addr_r;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  // Guard the pointers against a push when full or a pop when empty
  assign push = i_push && !o_full;
  assign pop = i_pop && !o_empty;

  assign o_empty = (count_r == '0);
  assign o_full = (count_r == COUNT_W'(DEPTH));
  assign o_data = storage_r[read_addr_r];

  // Advance pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_addr_r <= '0;
      read_addr_r <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        write_addr_r <= (write_addr_r == LAST_ADDR) ? '0 : write_addr_r + 1'b1;
      end
      if (pop) begin
        read_addr_r <= (read_addr_r == LAST_ADDR) ? '0 : read_addr_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // Write storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      storage_r[write_addr_r] <= i_data;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Handshake and occupancy checks
  no_push_full_a :
  assert property (!(i_push && o_full))
  else $error("oph_fifo: push while full");

  no_pop_empty_a :
  assert property (!(i_pop && o_empty))
  else $error("oph_fifo: pop while empty");

  count_bound_a :
  assert property (count_r <= COUNT_W'(DEPTH))
  else $error("oph_fifo: count %0d past depth", count_r);

  empty_pointers_a :
  assert property (o_empty |-> write_addr_r == read_addr_r)
  else $error("oph_fifo: empty with pointers apart");
`endif

endmodule
