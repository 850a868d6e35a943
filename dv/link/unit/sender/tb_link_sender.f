rtl/link/mo_link_pkg.sv
rtl/common/mo_ram_pkg.sv
rtl/common/mo_fifo.sv
rtl/common/mo_ram_tp_macro.sv
rtl/common/mo_ram_2p.sv
-f rtl/models.f
rtl/link/mo_link_framer.sv
rtl/link/mo_link_sender.sv
dv/link/unit/sender/tb_link_sender.sv
