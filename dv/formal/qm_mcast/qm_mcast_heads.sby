# heads are queued frames or copies of their own queue
[options]
mode bmc
depth 7
timeout 600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D CHECK_HEADS -F dv/formal/qm_mcast/formal_qm_mcast.f --top formal_qm_mcast
prep -top formal_qm_mcast
memory_map
opt -fast

[files]
rtl rtl
dv/formal/qm_mcast/formal_qm_mcast.f dv/formal/qm_mcast/formal_qm_mcast.f
dv/formal/qm_mcast/formal_qm_mcast.sv dv/formal/qm_mcast/formal_qm_mcast.sv
