[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top mo_fv_seg_offer \
  mo_pkg.sv mo_ram_pkg.sv mo_rtt_pkg.sv mo_fifo.sv mo_ram_sp.sv mo_ram_sp_macro.sv \
  mo_fv_ram_free.sv mo_rtt_buf.sv mo_fv_seg_offer.sv
prep -top mo_fv_seg_offer

[files]
../../rtl/pkg/mo_pkg.sv
../../rtl/common/mo_ram_pkg.sv
../../rtl/rtt/mo_rtt_pkg.sv
../../rtl/common/mo_fifo.sv
../../rtl/common/mo_ram_sp.sv
../../rtl/common/mo_ram_sp_macro.sv
mo_fv_ram_free.sv
../../rtl/rtt/mo_rtt_buf.sv
mo_fv_seg_offer.sv
