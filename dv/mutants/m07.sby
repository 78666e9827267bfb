# Configured flag on every flag write, whole block at the formal size, by induction
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D NAT_ASAP7_CELLS -G NUM_PORTS=2 -G QUEUES_PER_PORT=2 -G NUM_STREAMS=4 -G NUM_GROUPS=2 -G NUM_DESCRIPTORS=16 -F rtl/nat_ats.f nat_formal_icg.sv m07_check.sv --top nat_ats
prep -top nat_ats
flatten
memory_map -formal
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl
nat_formal_icg.sv
m07_check.sv
