[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v rrm_soft_slots.v slots_formal.sv --top slots_formal
prep -top slots_formal
memory_map
flatten
opt -full
techmap
opt -fast
setundef -anyseq
opt_clean

[files]
../../rtl/include/rrm_widths.vh
../../rtl/include/rrm_defs.vh
../../rtl/lib/rrm_ram_1r1w.v
../../rtl/lib/rrm_ram_1r1w_flops.v
../../rtl/lib/rrm_fifo.v
../../rtl/units/rrm_soft_slots.v
slots_formal.sv
