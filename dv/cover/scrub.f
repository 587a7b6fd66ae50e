dv/cover/oph_cover_scrub.sv
