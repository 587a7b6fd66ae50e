[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_slice_reg.sv oph_slice_mux.sv oph_ram_flops.sv oph_formal_regfile.sv oph_ram_1r1w.sv oph_rec.sv oph_formal_rec.sv --top oph_formal_rec
prep -top oph_formal_rec

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_slice_reg.sv
../../rtl/oph_slice_mux.sv
../../rtl/oph_ram_flops.sv
oph_formal_regfile.sv
../../rtl/oph_ram_1r1w.sv
../../rtl/oph_rec.sv
oph_formal_rec.sv
