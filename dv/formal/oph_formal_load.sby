[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 48
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_crc32.sv oph_load_image.sv oph_load.sv oph_formal_load.sv --top oph_formal_load
prep -top oph_formal_load

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_crc32.sv
../../rtl/oph_load_image.sv
../../rtl/oph_load.sv
oph_formal_load.sv
