dv/cover/oph_cover_lane.sv
dv/cover/oph_cover_leaf.sv
