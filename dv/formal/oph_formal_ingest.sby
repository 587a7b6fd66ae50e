[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_ingest.sv oph_formal_ingest.sv --top oph_formal_ingest
prep -top oph_formal_ingest

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_ingest.sv
oph_formal_ingest.sv
