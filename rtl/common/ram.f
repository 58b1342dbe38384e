rtl/common/hh_ram_sp.v
