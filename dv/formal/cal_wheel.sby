[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode bmc
reach: depth 8
reach: expect fail

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -D SGN_SMALL -D FORMAL -U SYNTHESIS --top sgn_formal_cal_wheel sgn_pkg.sv sgn_cal_pkg.sv sgn_formal_cal_wheel.sv
reach: read_slang -D SGN_SMALL -D FORMAL -D REACH -U SYNTHESIS --top sgn_formal_cal_wheel sgn_pkg.sv sgn_cal_pkg.sv sgn_formal_cal_wheel.sv
prep -top sgn_formal_cal_wheel

[files]
../../rtl/sgn_pkg.sv
../../rtl/sgn_cal_pkg.sv
sgn_formal_cal_wheel.sv
