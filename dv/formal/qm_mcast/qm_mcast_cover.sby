# cases the multicast proofs reach
[options]
mode cover
depth 21
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D CHECK_COVER -F dv/formal/qm_mcast/formal_qm_mcast.f --top formal_qm_mcast
prep -top formal_qm_mcast
memory_map
opt -fast

[files]
rtl rtl
dv/formal/qm_mcast/formal_qm_mcast.f dv/formal/qm_mcast/formal_qm_mcast.f
dv/formal/qm_mcast/formal_qm_mcast.sv dv/formal/qm_mcast/formal_qm_mcast.sv
