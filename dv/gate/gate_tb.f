-f dv/tb/tb_ports.f
