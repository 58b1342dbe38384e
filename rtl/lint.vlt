`verilator_config

// The synchronizer's last stage is the engine's asynchronous reset by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/hh_rst_sync.v"
