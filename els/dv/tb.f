+incdir+dv/tb
+incdir+dv/programs
dv/tb/els_tb_pkg.sv
dv/tb/els_tb.sv
dv/tb/els_litmus_cover.sv
