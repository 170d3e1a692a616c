+incdir+dv/unit/ctx
rtl/sgn_pkg.sv
rtl/sgn_rpt_pkg.sv
rtl/if/sgn_ctx_if.sv
rtl/if/sgn_stat_if.sv
rtl/if/sgn_held_if.sv
rtl/if/sgn_bytes_if.sv
rtl/sgn_ram_sp.sv
rtl/sgn_clock_gate.sv
rtl/sgn_fifo.sv
rtl/sgn_ctx_bank.sv
rtl/sgn_ctx.sv
dv/checkers/sgn_ctx_bank_chk.sv
dv/checkers/sgn_ctx_bank_bind.sv
dv/checkers/sgn_ctx_chk.sv
dv/checkers/sgn_ctx_bind.sv
dv/unit/common/sgn_unit_pkg.sv
dv/unit/common/sgn_unit_clock.sv
dv/unit/ctx/tb_ctx.sv
