// Flop array behind the RAM wrappers

module oph_ram_flops #(
  parameter int WORDS = 16,
  parameter int WIDTH = 24
) (
  input  logic                     i_clk,
  input  logic                     i_read_enable,
  input  logic [$clog2(WORDS)-1:0] i_read_address,
  output logic [        WIDTH-1:0] o_read_data,
  input  logic                     i_write_enable,
  input  logic [$clog2(WORDS)-1:0] i_write_address,
  input  logic [        WIDTH-1:0] i_write_data
);

  logic [WIDTH-1:0] memory[WORDS];
  logic [WIDTH-1:0] read_data_r;

  // Write the array
  // A plain always block lets the testbench backdoor write the same array.
  always @(posedge i_clk) begin
    if (i_write_enable) begin
      memory[i_write_address] <= i_write_data;
    end
  end

  // Read, old word on a same-address write
  always_ff @(posedge i_clk) begin
    if (i_read_enable) begin
      read_data_r <= memory[i_read_address];
    end
  end

  assign o_read_data = read_data_r;

endmodule
