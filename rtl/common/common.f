kpu_sync.v
kpu_capture.v
kpu_ram_1r1w.v
