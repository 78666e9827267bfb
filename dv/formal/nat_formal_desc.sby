# Descriptor manager, 4 queues and 16 descriptors
[tasks]
conservation
unique
order

[options]
mode bmc
conservation: depth 12
unique: depth 12
order: depth 14

[engines]
abc bmc3

[script]
conservation: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_CONSERVATION -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_desc.sv --top nat_formal_desc
unique: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_UNIQUE -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_desc.sv --top nat_formal_desc
order: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_ORDER -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_desc.sv --top nat_formal_desc
prep -top nat_formal_desc
flatten
memory_map -formal
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl ../../rtl
nat_formal_icg.sv
nat_formal_desc.sv
