dv/cover/oph_cover_load.sv
