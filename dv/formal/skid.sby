[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang rrm_skid.v skid_formal.sv --top skid_formal
prep -top skid_formal

[files]
../../rtl/lib/rrm_skid.v
skid_formal.sv
