# queue cells, headroom total and written cells equal the charges, given the charges proof
[options]
mode prove
depth 1
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D CHECK_COUNTS -D COUNT_QUEUE -D COUNT_TOTAL -D COUNT_WRITTEN -G MCAST_EN=0 -G RU_PORTS=1 -G DU_PORTS=1 -G PRIOS=2 -G GROUPS=2 -G CELLS=16 -G SLOTS=2 -F dv/formal/adm/formal_adm.f --top formal_adm
prep -top formal_adm
memory_map
opt -fast

[files]
rtl rtl
dv/formal/adm/formal_adm.f dv/formal/adm/formal_adm.f
dv/formal/adm/formal_adm.sv dv/formal/adm/formal_adm.sv
dv/formal/adm/formal_adm_carve.sv dv/formal/adm/formal_adm_carve.sv
