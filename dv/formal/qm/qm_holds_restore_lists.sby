# ends of the side list, walker frees and the held count when a removed entry is added back
[options]
mode bmc
depth 6
timeout 600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D CHECK_SIDE -D CHECK_OWNERSHIP -G HOLD_EN=1 -G HOLD_KIND=2 -G EPOCH_START=1 -F dv/formal/qm/formal_qm.f --top formal_qm
prep -top formal_qm
memory_map
opt -fast

[files]
rtl rtl
dv/formal/qm/formal_qm.f dv/formal/qm/formal_qm.f
dv/formal/qm/formal_qm.sv dv/formal/qm/formal_qm.sv
