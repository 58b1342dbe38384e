rtl/rope/hh_rope_rom.v
rtl/rope/hh_rope_add.v
rtl/rope/hh_rope_step.v
rtl/rope/hh_rope_phase.v
rtl/rope/hh_rope_lane.v
rtl/rope/hh_rope_wr.v
rtl/rope/hh_rope_map.v
rtl/rope/hh_rope_path.v
rtl/rope/hh_rope.v
