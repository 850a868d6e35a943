[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL --top mo_link_fv_replay \
  mo_link_pkg.sv mo_fifo.sv mo_link_framer.sv mo_link_sender.sv \
  mo_link_fv_state.sv mo_link_fv_replay_check.sv mo_link_fv_replay.sv
prep -top mo_link_fv_replay

[files]
../../rtl/link/mo_link_pkg.sv
../../rtl/common/mo_fifo.sv
../../rtl/link/mo_link_framer.sv
../../rtl/link/mo_link_sender.sv
mo_link_fv_state.sv
mo_link_fv_replay_check.sv
mo_link_fv_replay.sv
