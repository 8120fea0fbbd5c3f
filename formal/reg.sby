[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I. kpu_timebase.v kpu_reg_status.v kpu_reg_rws.v kpu_reg_file.v kpu_reg_table.v kpu_reg_icc.v kpu_reg_apb.v kpu_reg.v kpu_reg_formal.sv --top kpu_reg_formal
prep -top kpu_reg_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/reg/kpu_timebase.v
../rtl/reg/kpu_reg_status.v
../rtl/reg/kpu_reg_rws.v
../rtl/reg/kpu_reg_file.v
../rtl/reg/kpu_reg_table.v
../rtl/reg/kpu_reg_icc.v
../rtl/reg/kpu_reg_apb.v
../rtl/reg/kpu_reg.v
kpu_reg_formal.sv
