+incdir+include
+incdir+resolve
-F common/common.f
-F reg/reg.f
-F pin/pin.f
-F sensor/sensor.f
-F droop/droop.f
-F resolve/resolve.f
-F duty/duty.f
-F dvfs/dvfs.f
-F power/power.f
-F loop/loop.f
-F alloc/alloc.f
-F telem/telem.f
-F icc/icc.f
kpu_top.v
