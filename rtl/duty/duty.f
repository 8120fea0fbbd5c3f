kpu_duty.v
