+incdir+dv/unit/common
rtl/sgn_pkg.sv
rtl/if/sgn_cfg_if.sv
rtl/if/sgn_alloc_if.sv
rtl/if/sgn_job_if.sv
rtl/if/sgn_ledger_if.sv
rtl/sgn_ram_sp.sv
rtl/sgn_ram_1r1w.sv
rtl/sgn_ram_front.sv
rtl/sgn_clock_gate.sv
rtl/sgn_fifo.sv
rtl/sgn_grant_pkg.sv
rtl/sgn_grant_ledger.sv
rtl/sgn_grant_seal.sv
rtl/sgn_grant_stream.sv
rtl/sgn_grant.sv
dv/checkers/sgn_fifo_chk.sv
dv/checkers/sgn_fifo_bind.sv
dv/checkers/sgn_grant_chk.sv
dv/checkers/sgn_grant_bind.sv
dv/checkers/sgn_ram_front_chk.sv
dv/checkers/sgn_ram_front_bind.sv
dv/unit/common/sgn_unit_pkg.sv
dv/unit/common/sgn_unit_clock.sv
dv/unit/grant/tb_grant.sv
