# with the check clear the gate view changes nothing
[options]
mode bmc
depth 8
timeout 900
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_TWIN -G SCHED_PORTS=1 -G QUEUES=4 -G TWIN=1 -F dv/formal/gate/formal_gate.f --top formal_gate
prep -top formal_gate
memory_map
opt -fast

[files]
rtl rtl
dv/formal/gate/formal_gate.f dv/formal/gate/formal_gate.f
dv/formal/gate/formal_gate.sv dv/formal/gate/formal_gate.sv
