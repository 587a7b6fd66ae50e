rtl/oph_pkg.sv
rtl/oph_scrub.sv
dv/formal/oph_formal_scrub.sv
dv/scrub/oph_tb_scrub_lanes.sv
dv/scrub/oph_tb_scrub.sv
