kpu_icc_plane.v
kpu_icc_loop.v
kpu_icc.v
