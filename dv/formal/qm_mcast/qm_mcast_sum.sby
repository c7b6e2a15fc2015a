# held-cell count and the sum of its groups, given the free properties
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_SUM -F dv/formal/qm_mcast/formal_qm_mcast.f --top formal_qm_mcast
prep -top formal_qm_mcast
memory_map
opt -fast

[files]
rtl rtl
dv/formal/qm_mcast/formal_qm_mcast.f dv/formal/qm_mcast/formal_qm_mcast.f
dv/formal/qm_mcast/formal_qm_mcast.sv dv/formal/qm_mcast/formal_qm_mcast.sv
