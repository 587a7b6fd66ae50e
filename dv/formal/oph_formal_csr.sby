[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL oph_pkg.sv oph_csr_pkg.sv oph_csr_counter.sv oph_csr_counters.sv oph_csr_log.sv oph_csr_logs.sv oph_csr_bus.sv oph_csr_control.sv oph_csr_decision.sv oph_csr_scrub.sv oph_csr.sv oph_formal_csr.sv --top oph_formal_csr
prep -top oph_formal_csr

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_csr_pkg.sv
../../rtl/oph_csr_counter.sv
../../rtl/oph_csr_counters.sv
../../rtl/oph_csr_log.sv
../../rtl/oph_csr_logs.sv
../../rtl/oph_csr_bus.sv
../../rtl/oph_csr_control.sv
../../rtl/oph_csr_decision.sv
../../rtl/oph_csr_scrub.sv
../../rtl/oph_csr.sv
oph_formal_csr.sv
