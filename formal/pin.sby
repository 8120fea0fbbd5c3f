[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I. kpu_sync.v kpu_filter.v kpu_pin.v kpu_pin_formal.sv --top kpu_pin_formal
prep -top kpu_pin_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/common/kpu_sync.v
../rtl/pin/kpu_filter.v
../rtl/pin/kpu_pin.v
kpu_pin_formal.sv
