[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
prove: read_slang -DFORMAL -DWP_FV_JOINT -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched.v wp_sched_fv.sv
bmc: read_slang -DFORMAL -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched.v wp_sched_fv.sv
prep -top wp_sched
flatten
delete -output
opt -full
splitcells
opt -full
memory_map -formal
techmap
opt -fast
setundef -anyseq

[files]
rtl/wp_defs.vh
rtl/wp_sched_slot.v
rtl/wp_sched_queue.v
rtl/wp_sched.v
syn/formal/wp_sched_fv.sv
