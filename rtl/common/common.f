kpu_sync.v
