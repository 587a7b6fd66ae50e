rtl/oph_pkg.sv
dv/gates/oph_gates_backdoor.sv
dv/gates/oph_gates_xcheck.sv
dv/gates/oph_top.sv
