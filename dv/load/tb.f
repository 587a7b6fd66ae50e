-f rtl/oph.f
dv/load/oph_tb_load_dram.sv
dv/load/oph_tb_load_engine.sv
dv/load/oph_tb_load.sv
-f dv/cover/load.f
