kpu_timebase.v
kpu_reg_status.v
kpu_reg_rws.v
kpu_reg_file.v
kpu_reg_table.v
kpu_reg_icc.v
kpu_reg_apb.v
kpu_reg.v
