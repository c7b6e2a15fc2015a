# cases the proofs of a PCP hold reach
[options]
mode cover
depth 9
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_HOLD_COVER -G HOLD_EN=1 -G HOLD_KIND=1 -F dv/formal/qm/formal_qm.f --top formal_qm
prep -top formal_qm
memory_map
opt -fast

[files]
rtl rtl
dv/formal/qm/formal_qm.f dv/formal/qm/formal_qm.f
dv/formal/qm/formal_qm.sv dv/formal/qm/formal_qm.sv
