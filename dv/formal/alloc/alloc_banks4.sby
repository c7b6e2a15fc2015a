# four banks of four rows
[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_INVARIANTS -D CHECK_OWNERSHIP -D CHECK_PROGRESS -F dv/formal/alloc/formal_alloc.f --top formal_alloc
prep -top formal_alloc
memory_map
opt -fast

[files]
rtl rtl
dv/formal/alloc/formal_alloc.f dv/formal/alloc/formal_alloc.f
dv/formal/alloc/formal_alloc.sv dv/formal/alloc/formal_alloc.sv
