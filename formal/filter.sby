[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. kpu_filter.v kpu_filter_formal.sv --top kpu_filter_formal
prep -top kpu_filter_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/pin/kpu_filter.v
kpu_filter_formal.sv
