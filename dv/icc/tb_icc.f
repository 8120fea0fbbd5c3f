+incdir+../env
+incdir+.
kpu_icc_tb_pkg.sv
../plant/kpu_imon_model.sv
tb_icc.sv
