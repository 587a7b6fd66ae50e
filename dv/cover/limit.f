dv/cover/oph_cover_limit.sv
