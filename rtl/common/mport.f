rtl/common/hh_mport.v
