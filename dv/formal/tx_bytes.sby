[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS --top mo_fv_tx_bytes mo_pkg.sv mo_fifo.sv mo_tx.sv mo_fv_tx_bytes.sv
prep -top mo_fv_tx_bytes

[files]
../../rtl/pkg/mo_pkg.sv
../../rtl/common/mo_fifo.sv
../../rtl/tx/mo_tx.sv
mo_fv_tx_bytes.sv
