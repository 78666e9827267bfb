# Scheduler pipeline with the group state and the power unit, formal size 2 x 2
[tasks]
forwarding
cover

[options]
forwarding: mode bmc
forwarding: depth 22
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
forwarding: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_sched.sv --top nat_formal_sched
cover: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_COVER -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_sched.sv --top nat_formal_sched
prep -top nat_formal_sched

[files]
rtl ../../rtl
nat_formal_icg.sv
nat_formal_sched.sv
