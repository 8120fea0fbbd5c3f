[options]
mode bmc
depth 40

[engines]
smtbmc yices

[script]
read_slang -I. kpu_resolve_brake.v kpu_brake_formal.sv --top kpu_brake_formal
prep -top kpu_brake_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/resolve/kpu_resolve_min.vh
../rtl/resolve/kpu_resolve_brake.v
kpu_brake_formal.sv
