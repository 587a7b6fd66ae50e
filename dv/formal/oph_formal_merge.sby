[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 90
timeout 900
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_slice_mux.sv oph_fifo.sv oph_merge.sv oph_formal_storage.sv oph_formal_merge.sv --top oph_formal_merge
prep -top oph_formal_merge

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_slice_mux.sv
../../rtl/oph_fifo.sv
../../rtl/oph_merge.sv
oph_formal_storage.sv
oph_formal_merge.sv
