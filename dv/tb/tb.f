+incdir+../env
+incdir+../tests
+incdir+.
../env/kpu_apb_if.sv
../env/kpu_tb_pkg.sv
../plant/kpu_prochot_model.sv
../plant/kpu_pwrbrk_model.sv
../plant/kpu_sensor_model.sv
../plant/kpu_vr_model.sv
../plant/kpu_clkgen_model.sv
../plant/kpu_droop_model.sv
../plant/kpu_workload_model.sv
../plant/kpu_imon_model.sv
tb_top.sv
../tests/kpu_regs_check.c
