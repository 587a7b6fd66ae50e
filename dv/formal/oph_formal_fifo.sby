[tasks]
prove_depth3 prove depth3
prove_depth4 prove depth4
prove_wide3 prove wide3
cover_depth4 cover depth4

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
depth3: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=3 -G WIDTH=4 oph_slice_mux.sv oph_fifo.sv oph_formal_storage.sv oph_formal_fifo.sv --top oph_formal_fifo
depth4: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=4 -G WIDTH=4 oph_slice_mux.sv oph_fifo.sv oph_formal_storage.sv oph_formal_fifo.sv --top oph_formal_fifo
wide3: read_slang -D SYNTHESIS -D FORMAL -G DEPTH=3 -G WIDTH=34 oph_slice_mux.sv oph_fifo.sv oph_formal_storage.sv oph_formal_fifo.sv --top oph_formal_fifo
prep -top oph_formal_fifo

[files]
../../rtl/oph_slice_mux.sv
../../rtl/oph_fifo.sv
oph_formal_storage.sv
oph_formal_fifo.sv
