`verilator_config

// vp_osc samples the released ref reset as data in its power-on domain, so a
// ref reset blocks loads before the logic feeding the output stage is reset
lint_off -rule SYNCASYNCNET -file "*rtl/lib/vp_rst_sync.v"
