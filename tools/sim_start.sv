// Draws the random two-state start of kpu_top for one run.
module kpu_sim_start;
  int unsigned seed;

  // A batch compiles the design once with a fixed draw, so each run draws
  // its own start here, at time 0, from the seed it was given.
  initial begin
    if (!$value$plusargs("START_SEED=%d", seed)) $fatal(1, "no +START_SEED=N given");
    $poppy_redraw(seed);
  end
endmodule
