# the read path frees released cells only, with a PCP hold
[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_RELEASE -G HOLD_EN=1 -G HOLD_KIND=1 -F dv/formal/qm/formal_qm.f --top formal_qm
prep -top formal_qm
memory_map
opt -fast

[files]
rtl rtl
dv/formal/qm/formal_qm.f dv/formal/qm/formal_qm.f
dv/formal/qm/formal_qm.sv dv/formal/qm/formal_qm.sv
