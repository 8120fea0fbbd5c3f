// Testbench classes of the current limiter's unit bench.
package kpu_icc_tb_pkg;
`include "kpu_tb_common.svh"
`include "kpu_icc_model.svh"
endpackage
