rtl/sgn_pkg.sv
rtl/if/sgn_cfg_if.sv
rtl/if/sgn_alloc_if.sv
rtl/if/sgn_job_if.sv
rtl/if/sgn_err_if.sv
rtl/sgn_clock_gate.sv
rtl/sgn_act.sv
dv/checkers/sgn_act_chk.sv
dv/checkers/sgn_act_bind.sv
dv/unit/common/sgn_unit_pkg.sv
dv/unit/common/sgn_unit_clock.sv
dv/unit/act/tb_act.sv
