-f dv/cover/engine.f
-f dv/cover/load.f
dv/cover/oph_cover_ingest.sv
dv/cover/oph_cover_bank.sv
dv/cover/oph_cover_decide.sv
dv/cover/oph_cover_rec.sv
dv/cover/oph_cover_csr.sv
dv/cover/oph_cover_csr_decision.sv
dv/cover/oph_cover_counter.sv
dv/cover/oph_cover_hist.sv
dv/cover/oph_cover_limit.sv
dv/cover/oph_cover_pair.sv
dv/cover/oph_cover_limit_swap.sv
