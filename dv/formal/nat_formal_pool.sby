# Descriptor pool across the scheduler and the descriptor manager, formal size 2 x 2
[tasks]
conservation
cover

[options]
conservation: mode bmc
conservation: depth 32
cover: mode cover
cover: depth 27

[engines]
conservation: abc bmc3
cover: smtbmc yices

[script]
conservation: read_slang -D FORMAL -D NAT_ASAP7_CELLS -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_pool.sv --top nat_formal_pool
cover: read_slang -D FORMAL -D NAT_ASAP7_CELLS -D NAT_FORMAL_COVER -F rtl/nat_ats.f nat_formal_icg.sv nat_formal_pool.sv --top nat_formal_pool
prep -top nat_formal_pool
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
nat_formal_pool.sv
