[tasks]
prove
lists
reach

# Bounded at 40 cycles from reset, and the list invariants at 30. One turn of the 8-slot wheel
# plus an SI_MAX of 8 takes at least 63 cycles, and each step past 38 takes minutes with abc bmc3,
# so the bounds stop short of it. The list invariants stop at 30 to pay for cal_commit and
# cal_mode, which keep the lists through commits and the mode at every depth, so what rests on
# this bound is the linking of the placement and the joins of sgn_cal around the walked-node
# table, whose table and walk positions cal_due and cal_wheel prove alone.
[options]
mode bmc
prove: depth 40
lists: depth 30
reach: depth 40
reach: expect fail

[engines]
abc bmc3

[script]
prove: read_slang -D SGN_SMALL -D FORMAL -U SYNTHESIS --top sgn_formal_cal sgn_pkg.sv sgn_cal_pkg.sv sgn_cfg_if.sv sgn_walk_if.sv sgn_insert_if.sv sgn_commit_if.sv sgn_node_if.sv sgn_bytes_if.sv sgn_bitmap_if.sv sgn_stat_if.sv sgn_err_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_fifo.sv sgn_ram_fifo.sv sgn_clock_gate.sv sgn_cal_bank.sv sgn_cal_queue.sv sgn_cal_place.sv sgn_cal_walk.sv sgn_cal_due.sv sgn_cal_commit.sv sgn_cal.sv sgn_formal_cal_chk.sv sgn_formal_cal_bind.sv sgn_formal_cal.sv
lists: read_slang -D SGN_SMALL -D FORMAL -D LISTS -U SYNTHESIS --top sgn_formal_cal sgn_pkg.sv sgn_cal_pkg.sv sgn_cfg_if.sv sgn_walk_if.sv sgn_insert_if.sv sgn_commit_if.sv sgn_node_if.sv sgn_bytes_if.sv sgn_bitmap_if.sv sgn_stat_if.sv sgn_err_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_fifo.sv sgn_ram_fifo.sv sgn_clock_gate.sv sgn_cal_bank.sv sgn_cal_queue.sv sgn_cal_place.sv sgn_cal_walk.sv sgn_cal_due.sv sgn_cal_commit.sv sgn_cal.sv sgn_formal_cal_chk.sv sgn_formal_cal_bind.sv sgn_formal_cal.sv
reach: read_slang -D SGN_SMALL -D FORMAL -D REACH -U SYNTHESIS --top sgn_formal_cal sgn_pkg.sv sgn_cal_pkg.sv sgn_cfg_if.sv sgn_walk_if.sv sgn_insert_if.sv sgn_commit_if.sv sgn_node_if.sv sgn_bytes_if.sv sgn_bitmap_if.sv sgn_stat_if.sv sgn_err_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_fifo.sv sgn_ram_fifo.sv sgn_clock_gate.sv sgn_cal_bank.sv sgn_cal_queue.sv sgn_cal_place.sv sgn_cal_walk.sv sgn_cal_due.sv sgn_cal_commit.sv sgn_cal.sv sgn_formal_cal_chk.sv sgn_formal_cal_bind.sv sgn_formal_cal.sv
prep -top sgn_formal_cal

[files]
../../rtl/sgn_pkg.sv
../../rtl/sgn_cal_pkg.sv
../../rtl/if/sgn_cfg_if.sv
../../rtl/if/sgn_walk_if.sv
../../rtl/if/sgn_insert_if.sv
../../rtl/if/sgn_commit_if.sv
../../rtl/if/sgn_node_if.sv
../../rtl/if/sgn_bytes_if.sv
../../rtl/if/sgn_bitmap_if.sv
../../rtl/if/sgn_stat_if.sv
../../rtl/if/sgn_err_if.sv
../../rtl/sgn_ram_sp.sv
../../rtl/sgn_ram_1r1w.sv
../../rtl/sgn_fifo.sv
../../rtl/sgn_ram_fifo.sv
sgn_clock_gate.sv
../../rtl/sgn_cal_bank.sv
../../rtl/sgn_cal_queue.sv
../../rtl/sgn_cal_place.sv
../../rtl/sgn_cal_walk.sv
../../rtl/sgn_cal_due.sv
../../rtl/sgn_cal_commit.sv
../../rtl/sgn_cal.sv
../checkers/sgn_formal_cal_chk.sv
../checkers/sgn_formal_cal_bind.sv
sgn_formal_cal.sv
