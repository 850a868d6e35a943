[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top mo_link_fv_order \
  mo_link_pkg.sv mo_link_receiver.sv \
  mo_link_fv_state.sv mo_link_fv_order_check.sv mo_link_fv_order.sv
prep -top mo_link_fv_order

[files]
../../rtl/link/mo_link_pkg.sv
../../rtl/link/mo_link_receiver.sv
mo_link_fv_state.sv
mo_link_fv_order_check.sv
mo_link_fv_order.sv
