rtl/sgn_pkg.sv
rtl/if/sgn_stat_if.sv
rtl/if/sgn_err_if.sv
rtl/if/sgn_csr_if.sv
rtl/sgn_ram_sp.sv
rtl/sgn_ram_1r1w.sv
rtl/sgn_clock_gate.sv
rtl/sgn_ram_fifo.sv
rtl/sgn_stat_err.sv
rtl/sgn_stat.sv
dv/checkers/sgn_stat_chk.sv
dv/checkers/sgn_stat_bind.sv
dv/checkers/sgn_fifo_chk.sv
dv/checkers/sgn_ram_fifo_chk.sv
dv/checkers/sgn_ram_fifo_bind.sv
dv/unit/common/sgn_unit_pkg.sv
dv/unit/common/sgn_unit_clock.sv
dv/unit/stat/tb_stat.sv
