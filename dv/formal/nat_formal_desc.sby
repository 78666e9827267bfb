# Descriptor manager, 4 queues and 16 descriptors
[tasks]
conservation bounded
unique bounded
order bounded
cover reach
cover_full reach

[options]
mode bmc
conservation: depth 15
unique: depth 13
order: depth 16
cover: mode cover
cover: depth 16
cover_full: mode cover
cover_full: depth 28

[engines]
bounded: abc bmc3
reach: btor btormc

[script]
conservation: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_CONSERVATION -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_desc.sv --top nat_formal_desc
unique: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_UNIQUE -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_desc.sv --top nat_formal_desc
order: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_ORDER -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_desc.sv --top nat_formal_desc
cover: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_COVER -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_desc.sv --top nat_formal_desc
cover_full: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_COVER_FULL -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_desc.sv --top nat_formal_desc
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
