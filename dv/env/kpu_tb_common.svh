// Error counting, checks and measurements shared by every test.

int unsigned tb_errors = 0;
int unsigned tb_checks = 0;

function automatic void tb_fail(input string msg);
  tb_errors++;
  $error("FAIL: %s", msg);
endfunction

function automatic void tb_check(input bit cond, input string msg);
  tb_checks++;
  if (!cond) tb_fail(msg);
endfunction

function automatic void tb_info(input string msg);
  $display("INFO: %s", msg);
endfunction

// A measured figure against its bound, printed for the results table.
function automatic void tb_measure(input string name, input longint value, input longint bound,
                                   input string unit = "cycles");
  tb_checks++;
  $display("MEASURE %s = %0d %s (bound %0d)", name, value, unit, bound);
  if (value > bound) tb_fail($sformatf("%s took %0d %s, bound %0d", name, value, unit, bound));
endfunction

function automatic void tb_summary(input string name);
  if (tb_checks == 0) tb_fail($sformatf("test %s made no checks", name));
  $display("CHECKS %0d ERRORS %0d", tb_checks, tb_errors);
  if (tb_errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED");
endfunction
