[tasks]
flop4
flop5
ram4
ram5

[options]
mode prove

[engines]
abc pdr

[script]
flop4: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v fifo_formal.sv --top fifo_formal -G DEPTH=4
flop5: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v fifo_formal.sv --top fifo_formal -G DEPTH=5
ram4: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v fifo_formal.sv --top fifo_formal -G DEPTH=4 -G FLOP_BITS=0
ram5: read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v fifo_formal.sv --top fifo_formal -G DEPTH=5 -G FLOP_BITS=0
prep -top fifo_formal
memory_map
opt_clean

[files]
../../rtl/lib/rrm_ram_1r1w.v
../../rtl/lib/rrm_ram_1r1w_flops.v
../../rtl/lib/rrm_fifo.v
fifo_formal.sv
