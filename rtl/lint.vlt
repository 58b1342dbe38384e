`verilator_config

// The synchronizer's last stage is the engine's asynchronous reset by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/hh_rst_sync.v"

// hh_seq holds the whole job record. The reject bit (2) is acted on when the job
// is taken, and the low nine bits of J_MADDR (394 to 386) are zero, because
// tree-mask records are 512-byte aligned.
lint_off -rule UNUSEDSIGNAL -file "*rtl/seq/hh_seq.v" -match "*'seq_job_q'[394:386,2]*"
