-f rtl/oph.f
-f rtl/macros.f
dv/formal/oph_formal_pair.sv
dv/pair/oph_tb_pair.sv
dv/cover/oph_cover_pair.sv
