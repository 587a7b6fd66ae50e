dv/cover/oph_cover_lane.sv
dv/cover/oph_cover_leaf.sv
dv/cover/oph_cover_csr.sv
dv/cover/oph_cover_counter.sv
dv/cover/oph_cover_hist.sv
