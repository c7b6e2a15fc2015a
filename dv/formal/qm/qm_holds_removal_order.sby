# per-flow order across the removal of a flow entry
[options]
mode bmc
depth 7
timeout 600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D CHECK_FLOW -D CHECK_ORDER -G HOLD_EN=1 -G HOLD_KIND=2 -F dv/formal/qm/formal_qm.f --top formal_qm
prep -top formal_qm
memory_map
opt -fast

[files]
rtl rtl
dv/formal/qm/formal_qm.f dv/formal/qm/formal_qm.f
dv/formal/qm/formal_qm.sv dv/formal/qm/formal_qm.sv
