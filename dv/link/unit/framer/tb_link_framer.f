rtl/link/mo_link_pkg.sv
rtl/link/mo_link_framer.sv
dv/link/unit/framer/tb_link_framer.sv
