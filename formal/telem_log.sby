[tasks]
entries
drops

[options]
mode prove
drops: depth 6

[engines]
entries: abc pdr
drops: smtbmc yices

[script]
entries: read_slang -I. -DCHECK_ENTRIES kpu_ram_1r1w_stub.v kpu_telem_log.v kpu_telem_log_formal.sv --top kpu_telem_log_formal
drops: read_slang -I. -DCHECK_DROPS kpu_ram_1r1w_stub.v kpu_telem_log.v kpu_telem_log_formal.sv --top kpu_telem_log_formal
prep -top kpu_telem_log_formal

[files]
../rtl/include/kpu_defs.vh
../rtl/telem/kpu_telem_log.v
kpu_ram_1r1w_stub.v
kpu_telem_log_formal.sv
