# lossless cells on their own budgets, headroom within its limit
[options]
mode bmc
depth 6
timeout 2400

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D CHECK_BUDGETS -F dv/formal/adm/formal_adm.f --top formal_adm
prep -top formal_adm
memory_map
opt -fast

[files]
rtl rtl
dv/formal/adm/formal_adm.f dv/formal/adm/formal_adm.f
dv/formal/adm/formal_adm.sv dv/formal/adm/formal_adm.sv
dv/formal/adm/formal_adm_carve.sv dv/formal/adm/formal_adm_carve.sv
