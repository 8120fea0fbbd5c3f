kpu_loop_sum.v
kpu_loop_pi.v
kpu_loop_headroom.v
kpu_loop_scale.v
kpu_loop_hold.v
kpu_loop.v
