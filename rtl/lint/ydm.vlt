`verilator_config

// disable iff in the assertion macros reads the reset on the clock edge, so every reset net looks both synchronous and asynchronous
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*rst*'"
