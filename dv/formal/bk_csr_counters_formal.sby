[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . bk_ram_1w1r_formal.v bk_csr_counters.v bk_csr_counters_formal.sv --top bk_csr_counters_formal
prep -top bk_csr_counters_formal
techmap t:$shiftx
setundef -undriven -anyseq

[files]
../../rtl/bk_csr_counters.v
../../rtl/include/bk_defs.vh
bk_ram_1w1r_formal.v
bk_csr_counters_formal.sv
