# cases the stream proof reaches
[options]
mode cover
depth 12
timeout 600
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D CHECK_COVER -G SCHED_PORTS=1 -G QUEUES=4 -F dv/formal/preempt/formal_preempt.f --top formal_preempt
prep -top formal_preempt
memory_map
opt -fast

[files]
rtl rtl
dv/formal/preempt/formal_preempt.f dv/formal/preempt/formal_preempt.f
dv/formal/preempt/formal_preempt.sv dv/formal/preempt/formal_preempt.sv
