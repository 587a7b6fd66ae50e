rtl/oph_pkg.sv
dv/ecc/oph_tb_ecc.sv
