dv/cover/oph_cover_lane.sv
dv/cover/oph_cover_leaf.sv
dv/cover/oph_cover_reduce.sv
dv/cover/oph_cover_scrub.sv
dv/cover/oph_cover_engine.sv
