rtl/sgn_pkg.sv
rtl/if/sgn_cfg_if.sv
rtl/if/sgn_alloc_if.sv
rtl/if/sgn_job_if.sv
rtl/if/sgn_note_if.sv
rtl/if/sgn_ctx_if.sv
rtl/if/sgn_colorless_if.sv
rtl/sgn_ram_sp.sv
rtl/sgn_clock_gate.sv
rtl/sgn_fifo.sv
rtl/sgn_pred.sv
dv/checkers/sgn_fifo_chk.sv
dv/checkers/sgn_fifo_bind.sv
dv/checkers/sgn_pred_chk.sv
dv/checkers/sgn_pred_bind.sv
dv/unit/common/sgn_unit_pkg.sv
dv/unit/common/sgn_unit_clock.sv
dv/unit/pred/tb_pred.sv
