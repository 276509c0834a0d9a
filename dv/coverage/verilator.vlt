`verilator_config

// Only the RTL is measured, so the testbench and checkers get no line points. They
// would make the top-level model, whose compile is the long step, larger still.
coverage_off -file "*dv/*"
