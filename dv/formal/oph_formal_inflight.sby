[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 90
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_inflight.sv oph_formal_inflight.sv --top oph_formal_inflight
prep -top oph_formal_inflight

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_inflight.sv
oph_formal_inflight.sv
