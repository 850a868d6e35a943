rtl/pkg/mo_pkg.sv
rtl/common/mo_ram_pkg.sv
rtl/rx/mo_rx_pkg.sv
rtl/common/mo_fifo.sv
rtl/common/mo_skid.sv
rtl/common/mo_ram_tp_macro.sv
rtl/common/mo_ram_2p.sv
-f rtl/models.f
rtl/tx/mo_tx.sv
rtl/rx/mo_rx_tags.sv
rtl/rx/mo_rx_check.sv
rtl/rx/mo_rx_route.sv
rtl/rx/mo_rx.sv
dv/unit/run/tb_run.sv
