set_io_pin_constraint -pin_names clk_i -region top:62-76
