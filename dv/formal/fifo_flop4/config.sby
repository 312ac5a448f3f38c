[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . rrm_ram_1r1w.v rrm_ram_1r1w_flops.v rrm_fifo.v fifo_formal.sv --top fifo_formal \
-G DEPTH=4
--
prep -top fifo_formal

[files]
../../rtl/lib/rrm_ram_1r1w.v
../../rtl/lib/rrm_ram_1r1w_flops.v
../../rtl/lib/rrm_fifo.v
fifo_formal.sv
