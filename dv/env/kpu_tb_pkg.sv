// Testbench classes: APB driver, register model, reference model and scoreboard.
package kpu_tb_pkg;
`include "kpu_tb_common.svh"
`include "kpu_regmodel.svh"
`include "kpu_apb_driver.svh"
`include "kpu_icc_model.svh"
`include "kpu_refmodel.svh"
`include "kpu_power_model.svh"
`include "kpu_scoreboard.svh"
endpackage
