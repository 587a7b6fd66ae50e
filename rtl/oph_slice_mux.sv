// Word select steered in slices

module oph_slice_mux #(
  parameter  int WIDTH    = 64,
  parameter  int SLICE    = 8,
  parameter  int WAYS     = 2,
  localparam int SELECT_W = (WAYS > 1) ? $clog2(WAYS) : 1
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic                           i_select_load,
  input  logic [SELECT_W-1:0]            i_select_early,
  input  logic [    WAYS-1:0][WIDTH-1:0] i_data,
  output logic [   WIDTH-1:0]            o_data
);

  localparam int SLICES = (WIDTH + SLICE - 1) / SLICE;
  localparam int CODES = 1 << SELECT_W;

  logic [SLICES-1:0][SELECT_W-1:0] select_r;
  logic [CODES-1:0][WIDTH-1:0] words;

  if (WIDTH < 1 || SLICE < 1 || WAYS < 2) begin : gen_size_check
    $error("oph_slice_mux: WIDTH %0d, SLICE %0d and WAYS %0d are out of range", WIDTH, SLICE, WAYS);
  end

  // Copy the select, one copy per slice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      select_r <= '0;
    end else if (i_select_load) begin
      select_r <= {SLICES{i_select_early}};
    end
  end

  // Repeat the last way over the unused select codes
  // A select past the ways then reads a defined word, the same in simulation and netlist.
  for (genvar w = 0; w < CODES; w++) begin : gen_word
    localparam int SOURCE = (w < WAYS) ? w : WAYS - 1;

    assign words[w] = i_data[SOURCE];
  end

  // Steer each slice by its own copy
  for (genvar s = 0; s < SLICES; s++) begin : gen_slice
    localparam int LSB = s * SLICE;
    localparam int SLICE_W = (WIDTH - LSB < SLICE) ? WIDTH - LSB : SLICE;

    assign o_data[LSB+:SLICE_W] = words[select_r[s]][LSB+:SLICE_W];
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  // Every copy takes each load and holds between loads
  // A user without a reset starts with unknown copies, so the checks compare each copy with
  // its own past rather than with the other copies.
  select_loaded_a :
  assert property (i_rst_n && i_select_load |=> select_r === {SLICES{$past(i_select_early)}})
  else $error("oph_slice_mux: select copies missed their load");

  select_held_a :
  assert property (i_rst_n && !i_select_load |=> select_r === $past(select_r))
  else $error("oph_slice_mux: select copies changed without a load");

  // Copies agree once a reset or a load has set them all
  // A user may tie the reset high, so the qualifier takes an initial value instead of a reset.
  /* verilator lint_off PROCASSINIT */
  logic copies_set_r = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_select_load) begin
      copies_set_r <= 1'b1;
    end
  end

  select_copies_a :
  assert property (copies_set_r === 1'b1 |-> select_r === {SLICES{select_r[0]}})
  else $error("oph_slice_mux: select copies differ");
`endif
`ifdef FORMAL
  // Copies agree once a reset or a load has set them all
  logic settled_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_select_load) begin
      settled_r <= 1'b1;
    end
  end

  select_copies_p :
  assert property (@(posedge i_clk) !settled_r || select_r == {SLICES{select_r[0]}});
`endif

endmodule
