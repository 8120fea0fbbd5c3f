kpu_icc_plane.v
