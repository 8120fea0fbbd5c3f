[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. kpu_resolve_raise.v kpu_resolve_raise_formal.sv --top kpu_resolve_raise_formal
prep -top kpu_resolve_raise_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/resolve/kpu_resolve_raise.v
kpu_resolve_raise_formal.sv
