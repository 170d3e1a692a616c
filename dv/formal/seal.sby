[tasks]
gap
capacity
onu
reach

[options]
mode bmc
gap: depth 22
capacity: depth 14
onu: depth 22
reach: depth 22
reach: expect fail

[engines]
abc bmc3

[script]
gap: read_slang -D SGN_SMALL -D FORMAL -D SEAL_GAP -U SYNTHESIS --top sgn_formal_seal sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_seal.sv
capacity: read_slang -D SGN_SMALL -D FORMAL -D SEAL_CAPACITY -U SYNTHESIS --top sgn_formal_seal sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_seal.sv
onu: read_slang -D SGN_SMALL -D FORMAL -D SEAL_ONU -U SYNTHESIS --top sgn_formal_seal sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_seal.sv
reach: read_slang -D SGN_SMALL -D FORMAL -D REACH -U SYNTHESIS --top sgn_formal_seal sgn_pkg.sv sgn_grant_pkg.sv sgn_cfg_if.sv sgn_alloc_if.sv sgn_job_if.sv sgn_ledger_if.sv sgn_ram_sp.sv sgn_ram_1r1w.sv sgn_ram_front.sv sgn_fifo.sv sgn_clock_gate.sv sgn_grant_ledger.sv sgn_grant_seal.sv sgn_grant_stream.sv sgn_grant.sv sgn_formal_seal_chk.sv sgn_formal_seal_bind.sv sgn_formal_seal.sv
prep -top sgn_formal_seal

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
sgn_formal_seal.sv
