rtl/link/mo_link_pkg.sv
rtl/common/mo_ram_pkg.sv
rtl/common/mo_ram_tp_macro.sv
rtl/common/mo_ram_2p.sv
-f rtl/models.f
rtl/link/mo_link_receiver.sv
rtl/link/mo_link_deliver.sv
dv/link/unit/receiver/tb_receiver.sv
