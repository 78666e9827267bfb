# FRER descriptor flow, 2 functions per table, history length 4, 4-bit sequence numbers
[tasks]
order proof
latency proof
cover reach
fill_pass reach fill
fill_release reach fill

[options]
mode bmc
order: depth 33
latency: depth 38
cover: mode cover
cover: depth 26
fill: mode cover
fill_pass: depth 60
fill_release: depth 60

[engines]
order: abc scorr; dc2; bmc3
latency: abc scorr; dc2; bmc3 -c
reach: btor btormc

[script]
proof: read_slang -D FORMAL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_checker.sv nat_formal_frer_flow.sv --top nat_formal_frer_flow -G MAINTENANCE_SHARE=3
cover: read_slang -D FORMAL -D NAT_FORMAL_COVER -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_checker.sv nat_formal_frer_flow.sv --top nat_formal_frer_flow -G MAINTENANCE_SHARE=3
fill_pass: read_slang -D FORMAL -D NAT_FORMAL_FILL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_checker.sv nat_formal_frer_flow.sv --top nat_formal_frer_flow -G MAINTENANCE_SHARE=64 -G FILL_RELEASE=0
fill_release: read_slang -D FORMAL -D NAT_FORMAL_FILL -F rtl/nat_frer.f rtl/frer/checkers/nat_frer_checker.sv nat_formal_frer_flow.sv --top nat_formal_frer_flow -G MAINTENANCE_SHARE=64 -G FILL_RELEASE=1
prep -top nat_formal_frer_flow
# Each proof keeps the checker assertions of its property
order: chformal -assert -remove */t:$check */*a_token_admitted */*a_verdict_issued %u */*a_pass_owed %u */*a_pass_order %u */*a_release_owed %u */*a_release_order %u */*a_list_room %u */*a_reservations %u %d
latency: chformal -assert -remove */t:$check */*a_latency %d
cover: chformal -assert -remove
cover: chformal -cover -remove */*c_pass_full */*c_release_full %u
fill: chformal -assert -remove
fill_pass: chformal -cover -remove */t:$check */*c_pass_full %d
fill_release: chformal -cover -remove */t:$check */*c_release_full %d

[files]
rtl ../../rtl
nat_formal_frer_flow.sv
