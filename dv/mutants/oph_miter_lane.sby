[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc --keep-going yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_slice_reg.sv oph_slice_mux.sv oph_fifo.sv oph_formal_storage.sv oph_signature.sv oph_miter_ram_sp.sv oph_lane_gold.sv oph_lane_gate.sv oph_miter_clears.sv oph_miter_lane.sv --top oph_miter_lane
cutpoint -blackbox
prep -top oph_miter_lane

[files]
../rtl/oph_pkg.sv
../rtl/oph_slice_reg.sv
../rtl/oph_slice_mux.sv
../rtl/oph_fifo.sv
../dv/formal/oph_formal_storage.sv
../rtl/oph_signature.sv
../dv/mutants/oph_miter_ram_sp.sv
oph_lane_gold.sv
oph_lane_gate.sv
../dv/mutants/oph_miter_clears.sv
../dv/mutants/oph_miter_lane.sv
