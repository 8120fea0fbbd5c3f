kpu_filter.v
kpu_pin.v
