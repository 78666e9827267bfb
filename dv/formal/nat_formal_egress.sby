# Egress selection with the watch and the power unit, 2 x 2 and 1 x 4 queues
[tasks]
order_2x2 order
early_2x2 early
early_1x4 early
priority_2x2
priority_1x4
bound_1x4 bound
bound_cover_1x4

[options]
mode bmc
order: depth 9
early: depth 7
priority_2x2: depth 12
priority_1x4: depth 7
bound: depth 9
bound_cover_1x4: mode cover
bound_cover_1x4: depth 9

[engines]
smtbmc yices

[script]
order_2x2: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -D NAT_FORMAL_ORDER -G NUM_PORTS=2 -G QUEUES_PER_PORT=2 -G TIME_STEP_LOG2=40
early_2x2: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -D NAT_FORMAL_EARLY -G NUM_PORTS=2 -G QUEUES_PER_PORT=2 -G TIME_STEP_LOG2=40
early_1x4: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -D NAT_FORMAL_EARLY -G NUM_PORTS=1 -G QUEUES_PER_PORT=4 -G TIME_STEP_LOG2=40
priority_2x2: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -D NAT_FORMAL_PRIORITY -G NUM_PORTS=2 -G QUEUES_PER_PORT=2 -G TIME_STEP_LOG2=40
priority_1x4: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -D NAT_FORMAL_PRIORITY -G NUM_PORTS=1 -G QUEUES_PER_PORT=4 -G TIME_STEP_LOG2=40
bound_1x4: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -D NAT_FORMAL_BOUND -G NUM_PORTS=1 -G QUEUES_PER_PORT=4 -G TIME_STEP_LOG2=40
bound_cover_1x4: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -D NAT_FORMAL_COVER -G NUM_PORTS=1 -G QUEUES_PER_PORT=4 -G TIME_STEP_LOG2=40
prep -top nat_formal_egress

[files]
rtl ../../rtl
nat_formal_icg.sv
nat_formal_egress.sv
