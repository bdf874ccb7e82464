+incdir+dv/tb
+incdir+dv/ref
dv/tb/efe_tb_pkg.sv
dv/tb/efe_tb.sv
