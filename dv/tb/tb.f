--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/unit/common
+define+SGN_TB_ALLOC_MODEL
dv/tb/sgn_tb_if.sv
dv/tb/sgn_tb_pkg.sv
dv/tb/sgn_tb_probes.sv
dv/tb/tb_top.sv
