[options]
mode bmc
depth 200

[engines]
smtbmc yices

[script]
read_slang -I. kpu_duty.v kpu_duty_formal.sv --top kpu_duty_formal
prep -top kpu_duty_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/duty/kpu_duty.v
kpu_duty_formal.sv
