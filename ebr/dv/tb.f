+incdir+dv/tb
+incdir+dv/fetch
dv/tb/ebr_tb_pkg.sv
dv/tb/ebr_ref_model.sv
dv/tb/ebr_scoreboard.sv
dv/tb/ebr_tb.sv
