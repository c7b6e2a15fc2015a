# walker progress with paced pops
[options]
mode bmc
depth 18
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_WALK -G POP_RUN=2 -F dv/formal/qm/formal_qm.f --top formal_qm
prep -top formal_qm
memory_map
opt -fast

[files]
rtl rtl
dv/formal/qm/formal_qm.f dv/formal/qm/formal_qm.f
dv/formal/qm/formal_qm.sv dv/formal/qm/formal_qm.sv
