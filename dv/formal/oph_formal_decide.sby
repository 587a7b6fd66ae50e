[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_slice_reg.sv oph_decide.sv oph_formal_decide.sv --top oph_formal_decide
prep -top oph_formal_decide

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_slice_reg.sv
../../rtl/oph_decide.sv
oph_formal_decide.sv
