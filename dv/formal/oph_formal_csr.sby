[tasks]
prove_bus prove bus
prove_control prove control
prove_decision prove decision
prove_counters prove counters
prove_logs prove logs
prove_scrub prove scrub
prove_limit prove limit
cover_bus cover bus
cover_control cover control
cover_decision cover decision
cover_counters cover counters
cover_logs cover logs
cover_scrub cover scrub
cover_limit cover limit

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12
timeout 900

[engines]
smtbmc yices

[script]
bus: read_slang -D SYNTHESIS -D FORMAL -G PROVE_CONTROL=0 -G PROVE_DECISION=0 -G PROVE_COUNTERS=0 -G PROVE_LOGS=0 -G PROVE_SCRUB=0 -G PROVE_LIMIT=0 oph_pkg.sv oph_csr_pkg.sv oph_slice_reg.sv oph_csr_counter.sv oph_csr_counters.sv oph_csr_log.sv oph_csr_logs.sv oph_csr_bus.sv oph_csr_control.sv oph_csr_decision.sv oph_csr_scrub.sv oph_csr_limit.sv oph_csr_ch2.sv oph_csr.sv oph_formal_csr.sv --top oph_formal_csr
control: read_slang -D SYNTHESIS -D FORMAL -G PROVE_BUS=0 -G PROVE_DECISION=0 -G PROVE_COUNTERS=0 -G PROVE_LOGS=0 -G PROVE_SCRUB=0 -G PROVE_LIMIT=0 oph_pkg.sv oph_csr_pkg.sv oph_slice_reg.sv oph_csr_counter.sv oph_csr_counters.sv oph_csr_log.sv oph_csr_logs.sv oph_csr_bus.sv oph_csr_control.sv oph_csr_decision.sv oph_csr_scrub.sv oph_csr_limit.sv oph_csr_ch2.sv oph_csr.sv oph_formal_csr.sv --top oph_formal_csr
decision: read_slang -D SYNTHESIS -D FORMAL -G PROVE_BUS=0 -G PROVE_CONTROL=0 -G PROVE_COUNTERS=0 -G PROVE_LOGS=0 -G PROVE_SCRUB=0 -G PROVE_LIMIT=0 oph_pkg.sv oph_csr_pkg.sv oph_slice_reg.sv oph_csr_counter.sv oph_csr_counters.sv oph_csr_log.sv oph_csr_logs.sv oph_csr_bus.sv oph_csr_control.sv oph_csr_decision.sv oph_csr_scrub.sv oph_csr_limit.sv oph_csr_ch2.sv oph_csr.sv oph_formal_csr.sv --top oph_formal_csr
counters: read_slang -D SYNTHESIS -D FORMAL -G PROVE_BUS=0 -G PROVE_CONTROL=0 -G PROVE_DECISION=0 -G PROVE_LOGS=0 -G PROVE_SCRUB=0 -G PROVE_LIMIT=0 oph_pkg.sv oph_csr_pkg.sv oph_slice_reg.sv oph_csr_counter.sv oph_csr_counters.sv oph_csr_log.sv oph_csr_logs.sv oph_csr_bus.sv oph_csr_control.sv oph_csr_decision.sv oph_csr_scrub.sv oph_csr_limit.sv oph_csr_ch2.sv oph_csr.sv oph_formal_csr.sv --top oph_formal_csr
logs: read_slang -D SYNTHESIS -D FORMAL -G PROVE_BUS=0 -G PROVE_CONTROL=0 -G PROVE_DECISION=0 -G PROVE_COUNTERS=0 -G PROVE_SCRUB=0 -G PROVE_LIMIT=0 oph_pkg.sv oph_csr_pkg.sv oph_slice_reg.sv oph_csr_counter.sv oph_csr_counters.sv oph_csr_log.sv oph_csr_logs.sv oph_csr_bus.sv oph_csr_control.sv oph_csr_decision.sv oph_csr_scrub.sv oph_csr_limit.sv oph_csr_ch2.sv oph_csr.sv oph_formal_csr.sv --top oph_formal_csr
scrub: read_slang -D SYNTHESIS -D FORMAL -G PROVE_BUS=0 -G PROVE_CONTROL=0 -G PROVE_DECISION=0 -G PROVE_COUNTERS=0 -G PROVE_LOGS=0 -G PROVE_LIMIT=0 oph_pkg.sv oph_csr_pkg.sv oph_slice_reg.sv oph_csr_counter.sv oph_csr_counters.sv oph_csr_log.sv oph_csr_logs.sv oph_csr_bus.sv oph_csr_control.sv oph_csr_decision.sv oph_csr_scrub.sv oph_csr_limit.sv oph_csr_ch2.sv oph_csr.sv oph_formal_csr.sv --top oph_formal_csr
limit: read_slang -D SYNTHESIS -D FORMAL -G PROVE_BUS=0 -G PROVE_CONTROL=0 -G PROVE_DECISION=0 -G PROVE_COUNTERS=0 -G PROVE_LOGS=0 -G PROVE_SCRUB=0 oph_pkg.sv oph_csr_pkg.sv oph_slice_reg.sv oph_csr_counter.sv oph_csr_counters.sv oph_csr_log.sv oph_csr_logs.sv oph_csr_bus.sv oph_csr_control.sv oph_csr_decision.sv oph_csr_scrub.sv oph_csr_limit.sv oph_csr_ch2.sv oph_csr.sv oph_formal_csr.sv --top oph_formal_csr
prep -flatten -top oph_formal_csr
bus: cutpoint w:u_csr.read_data

[files]
../../rtl/oph_pkg.sv
../../rtl/oph_csr_pkg.sv
../../rtl/oph_slice_reg.sv
../../rtl/oph_csr_counter.sv
../../rtl/oph_csr_counters.sv
../../rtl/oph_csr_log.sv
../../rtl/oph_csr_logs.sv
../../rtl/oph_csr_bus.sv
../../rtl/oph_csr_control.sv
../../rtl/oph_csr_decision.sv
../../rtl/oph_csr_scrub.sv
../../rtl/oph_csr_limit.sv
../../rtl/oph_csr_ch2.sv
../../rtl/oph_csr.sv
oph_formal_csr.sv
