# cases the admission proofs reach
[options]
mode cover
depth 8
timeout 2400

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D CHECK_COVER -F dv/formal/adm/formal_adm.f --top formal_adm
prep -top formal_adm
memory_map
opt -fast

[files]
rtl rtl
dv/formal/adm/formal_adm.f dv/formal/adm/formal_adm.f
dv/formal/adm/formal_adm.sv dv/formal/adm/formal_adm.sv
dv/formal/adm/formal_adm_carve.sv dv/formal/adm/formal_adm_carve.sv
