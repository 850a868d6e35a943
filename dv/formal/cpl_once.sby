[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 15

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top mo_fv_cpl_once \
  mo_pkg.sv mo_ram_pkg.sv mo_fifo.sv mo_rr_arb.sv mo_ram_2p.sv mo_ram_tp_macro.sv \
  mo_cpl.sv mo_cpl_coal.sv mo_cpl_list.sv mo_fv_cpl_once.sv
prep -top mo_fv_cpl_once
memory_map
opt_clean

[files]
../../rtl/pkg/mo_pkg.sv
../../rtl/common/mo_ram_pkg.sv
../../rtl/common/mo_fifo.sv
../../rtl/common/mo_rr_arb.sv
../../rtl/common/mo_ram_2p.sv
../../rtl/common/mo_ram_tp_macro.sv
../../rtl/cpl/mo_cpl.sv
../../rtl/cpl/mo_cpl_coal.sv
../../rtl/cpl/mo_cpl_list.sv
mo_fv_cpl_once.sv
