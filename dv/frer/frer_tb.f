-F ../../rtl/nat_frer.f
-F ../../rtl/nat_frer_checkers.f
+incdir+tb
../common/nat_tb_common_pkg.sv
tb/nat_frer_tb_pkg.sv
tb/nat_frer_model_pkg.sv
../common/nat_apb_bfm.sv
tb/nat_frer_relay_bfm.sv
tb/nat_frer_sink_bfm.sv
tb/nat_frer_tb_checker.sv
tb/nat_frer_tb.sv
tb/nat_frer_cover.sv
fw/nat_frer_fw.c
