[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I. kpu_capture.v kpu_sync.v kpu_icc_plane.v kpu_icc_loop.v kpu_icc.v kpu_resolve_lowest.v kpu_resolve_max.v kpu_resolve_raise.v kpu_resolve_slice.v kpu_resolve_brake.v kpu_resolve.v kpu_icc_formal.sv --top kpu_icc_formal
cutpoint w:u_icc.u_loop.cap w:u_icc.u_loop.cap_active
prep -top kpu_icc_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/common/kpu_capture.v
../rtl/common/kpu_sync.v
../rtl/icc/kpu_icc_plane.v
../rtl/icc/kpu_icc_loop.v
../rtl/icc/kpu_icc.v
../rtl/resolve/kpu_resolve_min.vh
../rtl/resolve/kpu_resolve_lowest.v
../rtl/resolve/kpu_resolve_max.v
../rtl/resolve/kpu_resolve_raise.v
../rtl/resolve/kpu_resolve_slice.v
../rtl/resolve/kpu_resolve_brake.v
../rtl/resolve/kpu_resolve.v
kpu_icc_formal.sv
