# FRER ingress and sweeper under saturated ingress, 2 functions per table
[tasks]
gap gap_check
gap_unbounded gap_check
visit visit_check
visit_unbounded visit_check
cover

[options]
gap: mode bmc
gap: depth 300
gap_unbounded: mode prove
visit: mode bmc
visit: depth 300
visit_unbounded: mode prove
visit_unbounded: depth 40
cover: mode cover
cover: depth 48

[engines]
gap: abc bmc3
gap_unbounded: abc pdr
visit: abc bmc3
visit_unbounded: smtbmc yices
cover: smtbmc yices

[script]
gap: read_slang -D FORMAL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_ingress_checker.sv rtl/frer/checkers/nat_frer_sweep_checker.sv nat_formal_frer_sweep.sv --top nat_formal_frer_sweep
gap_unbounded: read_slang -D FORMAL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_ingress_checker.sv rtl/frer/checkers/nat_frer_sweep_checker.sv nat_formal_frer_sweep.sv --top nat_formal_frer_sweep
visit: read_slang -D FORMAL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_ingress_checker.sv rtl/frer/checkers/nat_frer_sweep_checker.sv nat_formal_frer_sweep.sv --top nat_formal_frer_sweep
visit_unbounded: read_slang -D FORMAL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_ingress_checker.sv rtl/frer/checkers/nat_frer_sweep_checker.sv nat_formal_frer_sweep.sv --top nat_formal_frer_sweep
cover: read_slang -D FORMAL -D NAT_FORMAL_COVER -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_ingress_checker.sv rtl/frer/checkers/nat_frer_sweep_checker.sv nat_formal_frer_sweep.sv --top nat_formal_frer_sweep
prep -top nat_formal_frer_sweep
# Each proof keeps the checker assertions of its property
gap_check: chformal -assert -remove */t:$check */*sweep_within_gap */*maintenance_within_share %u */*commands_alternate %u %d
visit_check: chformal -assert -remove */t:$check */*visit_within_bound */*request_order %u */*initialization_order %u */*index_in_table %u %d
cover: chformal -assert -remove

[files]
rtl ../../rtl
nat_formal_frer_sweep.sv
