[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 24
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_ingest.sv oph_inflight.sv oph_crc32.sv oph_load_image.sv oph_load.sv oph_formal_banks.sv --top oph_formal_banks
prep -top oph_formal_banks

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_ingest.sv
../../rtl/oph_inflight.sv
../../rtl/oph_crc32.sv
../../rtl/oph_load_image.sv
../../rtl/oph_load.sv
oph_formal_banks.sv
