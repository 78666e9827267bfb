# FRER recovery pipeline, 2 functions, history length 4, 4-bit sequence numbers
[tasks]
forwarding_member forwarding member
forwarding_compound forwarding compound
alone_member alone member
alone_compound alone compound
ram_member ram member
ram_compound ram compound
window_member window member
window_compound window compound
cover_member cover member
cover_compound cover compound

[options]
mode bmc
forwarding_member: depth 20
forwarding_compound: depth 18
alone_member: depth 19
alone_compound: depth 17
ram_member: depth 22
ram_compound: depth 20
window: depth 20
cover: mode cover
cover: depth 20

[engines]
forwarding: abc bmc3
alone: abc bmc3
ram: abc bmc3
window: abc bmc3
cover: smtbmc yices

[script]
member: read_slang -D FORMAL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_recover_checker.sv nat_formal_frer_recover.sv --top nat_formal_frer_recover -G INDIVIDUAL=1
compound: read_slang -D FORMAL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_recover_checker.sv nat_formal_frer_recover.sv --top nat_formal_frer_recover -G INDIVIDUAL=0
prep -top nat_formal_frer_recover
forwarding: chformal -assert -remove */t:$check */*start_row_written */*state_held_c1_c2 %u %d
alone: chformal -assert -remove */t:$check */*row_alone */*result_alone %u */*event_alone %u %d
ram: chformal -assert -remove */t:$check */*ram_* */*defer_with_c4_empty %u %d
window: chformal -assert -remove */t:$check */*window_no_copy %d
cover: chformal -assert -remove

[files]
rtl ../../rtl
nat_formal_frer_recover.sv
