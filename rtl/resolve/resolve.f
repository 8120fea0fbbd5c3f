kpu_resolve_slice.v
kpu_resolve.v
