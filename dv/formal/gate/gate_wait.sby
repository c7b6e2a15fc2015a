# a frame below a strict head that its gate holds back ends before that gate opens
[options]
mode bmc
depth 8
timeout 900
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_WAIT -G SCHED_PORTS=1 -G QUEUES=4 -G BYTE_AHEAD=0 -F dv/formal/gate/formal_gate.f --top formal_gate
prep -top formal_gate
memory_map
opt -fast

[files]
rtl rtl
dv/formal/gate/formal_gate.f dv/formal/gate/formal_gate.f
dv/formal/gate/formal_gate.sv dv/formal/gate/formal_gate.sv
