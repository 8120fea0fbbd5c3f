// Transaction-level model of the power estimator, loops and allocator.
