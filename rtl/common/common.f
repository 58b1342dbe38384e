rtl/common/hh_rst_sync.v
rtl/common/hh_fifo.v
rtl/common/hh_rd_guard.v
rtl/common/hh_skid.v
