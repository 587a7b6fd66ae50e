// RAM wrapper cut for the mutant miters

(* blackbox *)
module oph_ram_sp #(
  parameter int WORDS = 64,
  parameter int WIDTH = 24,
  parameter int FLOP_LIMIT_BITS = 1024
) (
  input  logic                     i_clk,
  input  logic                     i_enable,
  input  logic                     i_write,
  input  logic [$clog2(WORDS)-1:0] i_address,
  input  logic [        WIDTH-1:0] i_write_data,
  output logic [        WIDTH-1:0] o_read_data
);
endmodule
