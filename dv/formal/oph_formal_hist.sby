[tasks]
prove

[options]
prove: mode prove
prove: depth 10
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_csr_pkg.sv oph_ram_cut.sv oph_hist_bin.sv oph_hist.sv oph_formal_hist.sv --top oph_formal_hist
cutpoint -blackbox
prep -top oph_formal_hist

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_csr_pkg.sv
../../rtl/oph_hist_bin.sv
../../rtl/oph_hist.sv
oph_formal_hist.sv

[file oph_ram_cut.sv]
// RAM wrapper cut: every read returns a free word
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
