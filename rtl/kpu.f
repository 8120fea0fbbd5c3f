+incdir+include
-F common/common.f
-F reg/reg.f
-F pin/pin.f
-F sensor/sensor.f
-F resolve/resolve.f
-F duty/duty.f
kpu_top.v
