[tasks]
prove_node0 prove node0
prove_node1 prove node1
prove_leaf prove leaf
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_slice_reg.sv oph_slice_mux.sv oph_fifo.sv oph_signature.sv oph_ram_cut.sv oph_lane.sv oph_leaf.sv oph_formal_storage.sv oph_formal_writeback.sv --top oph_formal_writeback
cutpoint -blackbox
prep -top oph_formal_writeback
node0: chformal -assert -remove oph_formal_writeback/*leaf_* oph_formal_writeback/gen_bank?1?.*
node1: chformal -assert -remove oph_formal_writeback/*leaf_* oph_formal_writeback/gen_bank?0?.*
leaf: chformal -assert -remove oph_formal_writeback/*node_*

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_slice_reg.sv
../../rtl/oph_slice_mux.sv
../../rtl/oph_fifo.sv
../../rtl/oph_signature.sv
../../rtl/oph_lane.sv
../../rtl/oph_leaf.sv
oph_formal_storage.sv
oph_formal_writeback.sv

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
