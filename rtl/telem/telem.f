kpu_telem_residency.v
kpu_telem_log.v
kpu_telem.v
