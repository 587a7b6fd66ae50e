[tasks]
prove

[options]
prove: mode prove
prove: depth 8
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_ram_cut.sv oph_slice_reg.sv oph_pair.sv oph_formal_pair.sv --top oph_formal_pair
cutpoint -blackbox
prep -top oph_formal_pair

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_slice_reg.sv
../../rtl/oph_pair.sv
oph_formal_pair.sv

[file oph_ram_cut.sv]
// RAM wrapper cut: every read returns a free word
(* blackbox *)
module oph_ram_1r1w #(
  parameter int WORDS = 128,
  parameter int WIDTH = 128,
  parameter int FLOP_LIMIT_BITS = 4096
) (
  input  logic                     i_clk,
  input  logic                     i_read_enable,
  input  logic [$clog2(WORDS)-1:0] i_read_address,
  output logic [        WIDTH-1:0] o_read_data,
  input  logic                     i_write_enable,
  input  logic [$clog2(WORDS)-1:0] i_write_address,
  input  logic [        WIDTH-1:0] i_write_data
);
endmodule
