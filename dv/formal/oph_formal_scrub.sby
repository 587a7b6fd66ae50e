[tasks]
prove_full prove full
prove_busy prove busy
prove_result prove result
cover_busy cover busy

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 600

[engines]
smtbmc yices

[script]
full: read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_scrub.sv oph_formal_scrub.sv --top oph_formal_scrub
busy: read_slang -D SYNTHESIS -D FORMAL -G POSITIONS=24 -G NODE_POSITIONS=20 -G RESULT_LATENCY=3 -G BUSY_LATENCY=5 oph_pkg.sv oph_scrub.sv oph_formal_scrub.sv --top oph_formal_scrub
result: read_slang -D SYNTHESIS -D FORMAL -G POSITIONS=24 -G NODE_POSITIONS=20 -G RESULT_LATENCY=6 -G BUSY_LATENCY=2 oph_pkg.sv oph_scrub.sv oph_formal_scrub.sv --top oph_formal_scrub
prep -top oph_formal_scrub

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_scrub.sv
oph_formal_scrub.sv
