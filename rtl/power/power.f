kpu_power_tree.v
kpu_power_dynamic.v
kpu_power_leak.v
kpu_power_ewma.v
kpu_power.v
