`verilator_config

// disable iff in the assertion macros reads the reset on the clock edge, so every reset net looks both synchronous and asynchronous
lint_off -rule SYNCASYNCNET -file "*" -match "*flopped as both synchronous and async: '*rst*'"

// the synchronizer's own flops are released synchronously and reset asynchronously by design
lint_off -rule SYNCASYNCNET -file "*ydm_reset_sync.sv"
