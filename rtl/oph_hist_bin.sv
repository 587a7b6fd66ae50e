// Histogram bin of one score

module oph_hist_bin
  import oph_pkg::*;
(
  input  logic                      i_clk,
  input  score_t                    i_score,
  input  score_t                    i_base,
  input  logic   [HIST_SHIFT_W-1:0] i_shift,
  output logic   [  HIST_BIN_W-1:0] o_bin
);

  localparam int DIFF_W = SCORE_W + 1;
  localparam logic [HIST_BIN_W-1:0] BIN_BELOW = '0;
  localparam logic [HIST_BIN_W-1:0] BIN_ABOVE = HIST_BIN_W'(HIST_BINS - 1);
  // Quotients from this value up land in the top bin
  localparam int QUOTIENT_TOP = HIST_BINS - 2;
  // Copies of the shift, each steering one slice of the quotient
  localparam int SHIFT_COPIES = 3;
  localparam int QUOTIENT_SLICE = (SCORE_W + SHIFT_COPIES - 1) / SHIFT_COPIES;

  typedef logic signed [DIFF_W-1:0] difference_t;
  typedef logic [SCORE_W-1:0] quotient_t;

  difference_t difference_r;
  logic [SHIFT_COPIES-1:0][HIST_SHIFT_W-1:0] shift_r;
  quotient_t [SHIFT_COPIES-1:0] shifted;
  logic below_r;
  quotient_t quotient_r;
  logic above;

  if (QUOTIENT_TOP != 62 || HIST_BIN_W != 6) begin : gen_size_check
    $error("oph_hist_bin: the range check is built for 64 bins");
  end

  // Subtract the base at 26 bits, t + 1
  always_ff @(posedge i_clk) begin
    difference_r <= difference_t'(i_score) - difference_t'(i_base);
    shift_r <= {SHIFT_COPIES{i_shift}};
  end

  // Shift by 0 to 24, t + 2
  // A negative difference lands in bin 0 whatever its quotient, so the sign bit is dropped
  // before the shift.
  for (genvar k = 0; k < SHIFT_COPIES; k++) begin : gen_shift
    localparam int LSB = k * QUOTIENT_SLICE;
    localparam int WIDTH = (SCORE_W - LSB < QUOTIENT_SLICE) ? SCORE_W - LSB : QUOTIENT_SLICE;

    assign shifted[k] = quotient_t'(difference_r[SCORE_W-1:0]) >> shift_r[k];

    always_ff @(posedge i_clk) begin
      quotient_r[LSB+:WIDTH] <= shifted[k][LSB+:WIDTH];
    end
  end

  always_ff @(posedge i_clk) begin
    below_r <= difference_r[DIFF_W-1];
  end

  // Check the range, t + 3
  // A quotient of 62 or more has a bit set above bit 5 or bits 5 to 1 all set.
  assign above = (quotient_r[SCORE_W-1:HIST_BIN_W] != '0) || (&quotient_r[HIST_BIN_W-1:1]);

  always_comb begin
    if (below_r) begin
      o_bin = BIN_BELOW;
    end else if (above) begin
      o_bin = BIN_ABOVE;
    end else begin
      o_bin = quotient_r[HIST_BIN_W-1:0] + 1'b1;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Every copy of the shift is the same shift
  // The copies have no reset and load in every cycle, so the check starts after the first edge.
  shift_copies_a :
  assert property (1'b1 |=> !$isunknown(shift_r[0]) |-> shift_r == {SHIFT_COPIES{shift_r[0]}})
  else $error("oph_hist_bin: shift copies differ");

  // The top bin is taken only by a quotient past bin 62
  above_top_a :
  assert property (!below_r && !$isunknown(
    quotient_r
  ) |-> above == (int'(quotient_r) >= QUOTIENT_TOP))
  else $error("oph_hist_bin: quotient %0d checked as above %0d", quotient_r, above);
`endif

endmodule
