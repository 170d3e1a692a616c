--timescale 1ps/1ps
+incdir+dv/tb
dv/tb/sgn_tb_if.sv
dv/tb/sgn_tb_pkg.sv
dv/tb/sgn_tb_probes.sv
dv/tb/tb_top.sv
