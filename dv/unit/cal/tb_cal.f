+incdir+dv/unit/cal
rtl/sgn_pkg.sv
rtl/if/sgn_cfg_if.sv
rtl/if/sgn_walk_if.sv
rtl/if/sgn_insert_if.sv
rtl/if/sgn_commit_if.sv
rtl/if/sgn_node_if.sv
rtl/if/sgn_bytes_if.sv
rtl/if/sgn_bitmap_if.sv
rtl/if/sgn_stat_if.sv
rtl/if/sgn_err_if.sv
rtl/sgn_ram_sp.sv
rtl/sgn_ram_1r1w.sv
rtl/sgn_clock_gate.sv
rtl/sgn_fifo.sv
rtl/sgn_ram_fifo.sv
rtl/sgn_cal_pkg.sv
rtl/sgn_cal_bank.sv
rtl/sgn_cal_queue.sv
rtl/sgn_cal_place.sv
rtl/sgn_cal_walk.sv
rtl/sgn_cal_due.sv
rtl/sgn_cal_commit.sv
rtl/sgn_cal.sv
rtl/sgn_req_mux.sv
rtl/sgn_insert_mux.sv
dv/checkers/sgn_cal_chk.sv
dv/checkers/sgn_cal_bind.sv
dv/checkers/sgn_join_chk.sv
dv/checkers/sgn_join_bind.sv
dv/checkers/sgn_fifo_chk.sv
dv/checkers/sgn_fifo_bind.sv
dv/checkers/sgn_ram_fifo_chk.sv
dv/checkers/sgn_ram_fifo_bind.sv
dv/unit/common/sgn_unit_pkg.sv
dv/unit/common/sgn_unit_clock.sv
dv/unit/cal/tb_cal.sv
