+incdir+dv/unit/common
+incdir+dv/unit/sur
rtl/sgn_pkg.sv
rtl/if/sgn_cfg_if.sv
rtl/if/sgn_job_if.sv
rtl/if/sgn_visit_if.sv
rtl/if/sgn_ledger_if.sv
rtl/if/sgn_ctx_if.sv
rtl/if/sgn_colorless_if.sv
rtl/if/sgn_alloc_if.sv
rtl/if/sgn_bitmap_if.sv
rtl/if/sgn_insert_if.sv
rtl/sgn_ram_sp.sv
rtl/sgn_ram_1r1w.sv
rtl/sgn_ram_front.sv
rtl/sgn_clock_gate.sv
rtl/sgn_fifo.sv
rtl/sgn_sur_pkg.sv
rtl/sgn_sur_fill.sv
rtl/sgn_sur_pass.sv
rtl/sgn_sur_write.sv
rtl/sgn_sur.sv
dv/checkers/sgn_fifo_chk.sv
dv/checkers/sgn_fifo_bind.sv
dv/checkers/sgn_sur_chk.sv
dv/checkers/sgn_sur_bind.sv
dv/checkers/sgn_sur_idle_chk.sv
dv/checkers/sgn_sur_idle_bind.sv
dv/checkers/sgn_ram_front_chk.sv
dv/checkers/sgn_ram_front_bind.sv
dv/unit/common/sgn_unit_pkg.sv
dv/unit/common/sgn_unit_clock.sv
dv/unit/sur/tb_sur.sv
