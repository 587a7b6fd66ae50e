+incdir+dv/top
-f rtl/oph.f
-f rtl/macros.f
dv/top/oph_tb_top_pkg.sv
dv/top/oph_tb_stream.sv
dv/top/oph_tb_dram.sv
dv/top/oph_tb_host.sv
dv/top/oph_tb_sink.sv
dv/top/oph_tb_trigger.sv
dv/top/oph_tb_scoreboard.sv
dv/top/oph_tb_top.sv
-f dv/cover/top.f
