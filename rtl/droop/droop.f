kpu_droop.v
