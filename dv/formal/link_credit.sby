[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top mo_link_fv_credit \
  mo_link_pkg.sv mo_fifo.sv mo_link_sender.sv \
  mo_link_fv_state.sv mo_link_fv_credit_check.sv mo_link_fv_credit.sv
prep -top mo_link_fv_credit

[files]
../../rtl/link/mo_link_pkg.sv
../../rtl/common/mo_fifo.sv
../../rtl/link/mo_link_sender.sv
mo_link_fv_state.sv
mo_link_fv_credit_check.sv
mo_link_fv_credit.sv
