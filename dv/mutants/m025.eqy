# SYNTHESIS leaves out the assertion blocks, which the proof front end cannot read.
[gold]
read_slang -D SYNTHESIS gold/rtl/pkg/mo_pkg.sv gold/rtl/sqf/mo_sqf_buf.sv --top mo_sqf_buf
prep -top mo_sqf_buf

[gate]
read_slang -D SYNTHESIS gate/rtl/pkg/mo_pkg.sv gate/rtl/sqf/mo_sqf_buf.sv --top mo_sqf_buf
prep -top mo_sqf_buf

# Partitions with memories skip the SAT strategy and fall through to SymbiYosys
[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
