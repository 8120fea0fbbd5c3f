[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -I. kpu_resolve_lowest.v kpu_resolve_max.v kpu_resolve_raise.v kpu_resolve_slice.v kpu_resolve_brake.v kpu_resolve.v kpu_resolve_formal.sv --top kpu_resolve_formal
prep -top kpu_resolve_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/resolve/kpu_resolve_min.vh
../rtl/resolve/kpu_resolve_lowest.v
../rtl/resolve/kpu_resolve_max.v
../rtl/resolve/kpu_resolve_raise.v
../rtl/resolve/kpu_resolve_slice.v
../rtl/resolve/kpu_resolve_brake.v
../rtl/resolve/kpu_resolve.v
kpu_resolve_formal.sv
