[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_limit.sv oph_formal_limit.sv --top oph_formal_limit
prep -top oph_formal_limit

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_limit.sv
oph_formal_limit.sv
