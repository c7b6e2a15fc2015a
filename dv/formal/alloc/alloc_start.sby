# first offers after reset
[options]
mode bmc
depth 5
timeout 120

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_START -F dv/formal/alloc/formal_alloc.f --top formal_alloc
prep -top formal_alloc
memory_map
opt -fast

[files]
rtl rtl
dv/formal/alloc/formal_alloc.f dv/formal/alloc/formal_alloc.f
dv/formal/alloc/formal_alloc.sv dv/formal/alloc/formal_alloc.sv
