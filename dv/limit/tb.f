rtl/oph_pkg.sv
rtl/oph_limit.sv
dv/formal/oph_formal_limit.sv
dv/limit/oph_tb_limit.sv
