# Egress selection with the watch and the power unit, 2 x 2 and 1 x 4 queues
[tasks]
order_2x2 order proof_2x2
early_2x2 early proof_2x2
early_1x4 early proof_1x4
priority_2x2 priority proof_2x2
priority_1x4 priority proof_1x4
bound_1x4 bound proof_1x4
cover_2x2 cover
bound_cover_1x4 cover
rearm_cover_2x2 cover rearm
rearm_cover_1x4 cover rearm

[options]
mode bmc
order: depth 9
early_2x2: depth 7
early_1x4: depth 8
priority_2x2: depth 12
priority_1x4: depth 9
bound: depth 10
cover: mode cover
cover: depth 9
rearm: skip 8

[engines]
smtbmc yices

[script]
proof_2x2: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f rtl/checkers/nat_egress_checker.sv nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -G NUM_PORTS=2 -G QUEUES_PER_PORT=2 -G TIME_STEP_LOG2=40
proof_1x4: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f rtl/checkers/nat_egress_checker.sv nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -G NUM_PORTS=1 -G QUEUES_PER_PORT=4 -G TIME_STEP_LOG2=40
cover_2x2: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_COVER -F rtl/nat_ats.f rtl/checkers/nat_egress_checker.sv nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -G NUM_PORTS=2 -G QUEUES_PER_PORT=2 -G TIME_STEP_LOG2=40
bound_cover_1x4: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_COVER -F rtl/nat_ats.f rtl/checkers/nat_egress_checker.sv nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -G NUM_PORTS=1 -G QUEUES_PER_PORT=4 -G TIME_STEP_LOG2=40
rearm_cover_2x2: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_COVER -D NAT_FORMAL_REARM -F rtl/nat_ats.f rtl/checkers/nat_egress_checker.sv nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -G NUM_PORTS=2 -G QUEUES_PER_PORT=2 -G TIME_STEP_LOG2=40
rearm_cover_1x4: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_COVER -D NAT_FORMAL_REARM -F rtl/nat_ats.f rtl/checkers/nat_egress_checker.sv nat_formal_icg.sv nat_formal_egress.sv --top nat_formal_egress -G NUM_PORTS=1 -G QUEUES_PER_PORT=4 -G TIME_STEP_LOG2=40
prep -top nat_formal_egress
# Each proof keeps the checker assertions of its property and the epoch check
order: chformal -assert -remove */t:$check */*offer_matches_head */*accept_of_offered_head %u */*accept_matches_transfer %u */*accept_of_copied_head %u */*idle_after_transfer %u */*classes_exclusive %u */*epoch_matches %u %d
early: chformal -assert -remove */t:$check */*offer_not_early */*epoch_matches %u %d
priority: chformal -assert -remove */t:$check */*class0_behind_class1 */*epoch_matches %u %d
bound: chformal -assert -remove */t:$check */*offer_within_bound */*epoch_matches %u %d
cover: chformal -assert -remove

[files]
rtl ../../rtl
nat_formal_icg.sv
nat_formal_egress.sv
