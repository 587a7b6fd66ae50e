// Synchronous FIFO in flops

module oph_fifo #(
  parameter int DEPTH = 16,
  parameter int WIDTH = 8
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_flush,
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
  // Copies of the read pointer on a wide FIFO, each steering a slice of the head word
  localparam int SELECT_SLICE = 16;
  localparam int SELECT_COPIES = (WIDTH + SELECT_SLICE - 1) / SELECT_SLICE;

  logic [WIDTH-1:0] storage_r[DEPTH];
  logic [ADDR_W-1:0] write_addr_r;
  logic [ADDR_W-1:0] read_addr_r;
  logic [ADDR_W-1:0] read_next;
  logic [COUNT_W-1:0] count_r;
  logic push;
  logic pop;

  // Guard the pointers against a push when full or a pop when empty, and drop both on a flush
  assign push = i_push && !o_full && !i_flush;
  assign pop = i_pop && !o_empty && !i_flush;

  assign o_empty = (count_r == '0);
  assign o_full = (count_r == COUNT_W'(DEPTH));
  assign read_next = (read_addr_r == LAST_ADDR) ? '0 : read_addr_r + 1'b1;

  // Advance pointers and count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_addr_r <= '0;
      read_addr_r <= '0;
      count_r <= '0;
    end else begin
      if (push) begin
        write_addr_r <= (write_addr_r == LAST_ADDR) ? '0 : write_addr_r + 1'b1;
      end
      if (pop) begin
        read_addr_r <= read_next;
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

  // Read the head word
  if (SELECT_COPIES > 1 && DEPTH > 1) begin : gen_head
    logic [DEPTH-1:0][WIDTH-1:0] words;
    logic select_load;
    logic [ADDR_W-1:0] select_next;

    for (genvar d = 0; d < DEPTH; d++) begin : gen_word
      assign words[d] = storage_r[d];
    end

    // Follow the read pointer, back to word 0 on a flush
    assign select_load = pop || i_flush;
    assign select_next = i_flush ? '0 : read_next;

    oph_slice_mux #(
      .WIDTH(WIDTH),
      .SLICE(SELECT_SLICE),
      .WAYS (DEPTH)
    ) u_head (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_select_load (select_load),
      .i_select_early(select_next),
      .i_data        (words),
      .o_data        (o_data)
    );
  end else begin : gen_head
    assign o_data = storage_r[read_addr_r];
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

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

  // Flush checks
  flush_empties_a :
  assert property (i_flush |=> o_empty)
  else $error("oph_fifo: entries kept over a flush");

  flush_pointers_a :
  assert property (i_flush |=> write_addr_r == '0 && read_addr_r == '0)
  else $error("oph_fifo: pointers kept over a flush");

  // The head word is the word at the read pointer
  head_word_a :
  assert property (o_data === storage_r[read_addr_r])
  else $error("oph_fifo: head word is not the word at read pointer %0d", read_addr_r);
`endif
`ifdef FORMAL
  head_word_p :
  assert property (@(posedge i_clk) !i_rst_n || o_data == storage_r[read_addr_r]);
`endif

endmodule
