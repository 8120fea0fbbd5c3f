kpu_resolve_raise.v
kpu_resolve_max.v
kpu_resolve_lowest.v
kpu_resolve_slice.v
kpu_resolve_brake.v
kpu_resolve.v
