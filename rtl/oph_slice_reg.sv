// Register loaded in slices

module oph_slice_reg #(
  parameter int WIDTH = 64,
  parameter int SLICE = 8
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_load_early,
  input  logic [WIDTH-1:0] i_data,
  output logic [WIDTH-1:0] o_data
);

  localparam int SLICES = (WIDTH + SLICE - 1) / SLICE;

  logic [SLICES-1:0] load_r;
  logic [ WIDTH-1:0] data_r;

  if (WIDTH < 1 || SLICE < 1) begin : gen_size_check
    $error("oph_slice_reg: WIDTH and SLICE must be positive, got %0d and %0d", WIDTH, SLICE);
  end

  // Copy the load enable, one copy per slice
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= '0;
    end else begin
      load_r <= {SLICES{i_load_early}};
    end
  end

  // Load each slice under its own copy
  for (genvar s = 0; s < SLICES; s++) begin : gen_slice
    localparam int LSB = s * SLICE;
    localparam int SLICE_W = (WIDTH - LSB < SLICE) ? WIDTH - LSB : SLICE;

    always_ff @(posedge i_clk) begin
      if (load_r[s]) begin
        data_r[LSB+:SLICE_W] <= i_data[LSB+:SLICE_W];
      end
    end
  end

  assign o_data = data_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !$sampled(i_rst_n));

  // Copies agree
  load_copies_a :
  assert property (load_r == {SLICES{load_r[0]}})
  else $error("oph_slice_reg: load enable copies differ");

  // The copies follow the early load by one cycle
  load_follows_a :
  assert property (i_rst_n |=> load_r[0] === $past(i_load_early))
  else $error("oph_slice_reg: load enable apart from the early load a cycle before");

  // Load and hold
  data_loaded_a :
  assert property (i_rst_n && load_r[0] |=> o_data === $past(i_data))
  else $error("oph_slice_reg: register missed its load");

  data_held_a :
  assert property (i_rst_n && !load_r[0] |=> o_data === $past(o_data))
  else $error("oph_slice_reg: register changed without a load");
`endif
`ifdef FORMAL
  load_copies_p :
  assert property (@(posedge i_clk) !i_rst_n || load_r == {SLICES{load_r[0]}});
`endif

endmodule
