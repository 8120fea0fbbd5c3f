kpu_alloc_lanes.v
kpu_alloc.v
