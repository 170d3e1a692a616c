[tasks]
fits bitwuzla
listed bmc3
ledger yices
reach_fits yices
reach_listed yices

[options]
ledger: mode prove
~ledger: mode bmc
fits: depth 8
listed: depth 24
ledger: depth 2
reach_fits: depth 8
reach_fits: expect fail
reach_listed: depth 24
reach_listed: expect fail

[engines]
bmc3: abc bmc3
bitwuzla: smtbmc bitwuzla
yices: smtbmc yices

[script]
fits: read_slang -D SGN_SMALL -D FORMAL -D FIXED_FRAME -D SERVICE_FITS -U SYNTHESIS --top sgn_formal_grant sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_service_grant_chk.sv sgn_formal_service_grant_bind.sv sgn_formal_grant.sv
listed: read_slang -D SGN_SMALL -D FORMAL -D FIXED_FRAME -D SERVICE_LISTED -U SYNTHESIS --top sgn_formal_grant sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_service_grant_chk.sv sgn_formal_service_grant_bind.sv sgn_formal_grant.sv
ledger: read_slang -D SGN_SMALL -D FORMAL -D LEDGER_ROOM -U SYNTHESIS --top sgn_formal_grant sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_service_grant_chk.sv sgn_formal_service_grant_bind.sv sgn_formal_grant.sv
reach_fits: read_slang -D SGN_SMALL -D FORMAL -D FIXED_FRAME -D REACH_FITS -U SYNTHESIS --top sgn_formal_grant sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_service_grant_chk.sv sgn_formal_service_grant_bind.sv sgn_formal_grant.sv
reach_listed: read_slang -D SGN_SMALL -D FORMAL -D FIXED_FRAME -D REACH_LISTED -U SYNTHESIS --top sgn_formal_grant sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_service_grant_chk.sv sgn_formal_service_grant_bind.sv sgn_formal_grant.sv
prep -top sgn_formal_grant

[files]
../../rtl/sgn_pkg.sv
../../rtl/sgn_grant_pkg.sv
../../rtl/if/sgn_cfg_if.sv
../../rtl/if/sgn_alloc_if.sv
../../rtl/if/sgn_job_if.sv
../../rtl/if/sgn_ledger_if.sv
../../rtl/sgn_ram_sp.sv
../../rtl/sgn_ram_1r1w.sv
../../rtl/sgn_ram_front.sv
../../rtl/sgn_fifo.sv
sgn_clock_gate.sv
../../rtl/sgn_grant_ledger.sv
../../rtl/sgn_grant_seal.sv
../../rtl/sgn_grant_stream.sv
../../rtl/sgn_grant.sv
../checkers/sgn_formal_seal_chk.sv
../checkers/sgn_formal_seal_bind.sv
../checkers/sgn_formal_service_grant_chk.sv
../checkers/sgn_formal_service_grant_bind.sv
sgn_formal_grant.sv
