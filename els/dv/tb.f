+incdir+dv/tb
dv/tb/els_tb_pkg.sv
dv/tb/els_tb.sv
