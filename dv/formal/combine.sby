[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . rrm_soft_combine.v combine_formal.sv --top combine_formal
prep -top combine_formal
memory_map
opt_clean

[files]
../../rtl/include/rrm_widths.vh
../../rtl/include/rrm_defs.vh
../../rtl/units/rrm_soft_combine.v
combine_formal.sv
