rtl/sgn_pkg.sv
rtl/sgn_rpt_pkg.sv
rtl/if/sgn_cfg_if.sv
rtl/if/sgn_ctx_if.sv
rtl/if/sgn_held_if.sv
rtl/if/sgn_buffer_if.sv
rtl/if/sgn_bitmap_if.sv
rtl/if/sgn_ffs_if.sv
rtl/if/sgn_err_if.sv
rtl/if/sgn_ingest_if.sv
rtl/sgn_clock_gate.sv
rtl/sgn_fifo.sv
rtl/sgn_rpt_fifo.sv
rtl/sgn_rpt_rate.sv
rtl/sgn_rpt_take.sv
rtl/sgn_rpt_ingest.sv
rtl/sgn_rpt_held.sv
rtl/sgn_rpt_bitmap.sv
rtl/sgn_rpt.sv
dv/checkers/sgn_fifo_chk.sv
dv/checkers/sgn_fifo_bind.sv
dv/checkers/sgn_rpt_chk.sv
dv/checkers/sgn_rpt_bind.sv
dv/checkers/sgn_rpt_fifo_chk.sv
dv/checkers/sgn_rpt_fifo_bind.sv
dv/checkers/sgn_rpt_take_chk.sv
dv/checkers/sgn_rpt_take_bind.sv
dv/checkers/sgn_rpt_ingest_chk.sv
dv/checkers/sgn_rpt_ingest_bind.sv
dv/checkers/sgn_rpt_held_chk.sv
dv/checkers/sgn_rpt_held_bind.sv
dv/unit/common/sgn_unit_pkg.sv
dv/unit/common/sgn_unit_clock.sv
dv/unit/rpt/tb_rpt.sv
