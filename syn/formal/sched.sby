[tasks]
order: induction
size: induction
held: pdr
work: pdr
slot: induction
store: induction
fullgate: bounded
reach
progress: deep

[options]
induction: mode prove
induction: depth 16
pdr: mode prove
bounded: mode bmc
fullgate: depth 24
reach: mode cover
reach: depth 30
deep: mode bmc
progress: depth 73

[engines]
induction: smtbmc yices
pdr: abc pdr
bounded: smtbmc yices
reach: smtbmc yices
deep: abc bmc3

[script]
order: read_slang -DFORMAL -DWP_FV_QUEUE -DWP_FV_ORDER -DWP_FV_RELEASE -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
size: read_slang -DFORMAL -DWP_FV_QUEUE -DWP_FV_ORDER -DWP_FV_RELEASE -DWP_FV_SIZE -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
held: read_slang -DFORMAL -DWP_FV_JOINT -DWP_FV_HELD -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
work: read_slang -DFORMAL -DWP_FV_JOINT -DWP_FV_WORK -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
slot: read_slang -DFORMAL -DWP_FV_QUEUE -DWP_FV_ORDER -DWP_FV_RELEASE -DWP_FV_SLOT -DWP_FV_BEAT -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
store: read_slang -DFORMAL -DWP_FV_QUEUE -DWP_FV_ORDER -DWP_FV_RELEASE -DWP_FV_SLOT -DWP_FV_BEAT -DWP_FV_STORE -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
fullgate: read_slang -DFORMAL -DWP_FV_QUEUE -DWP_FV_RELEASE -DWP_FV_FULL_GATE -DWP_FV_SIZE -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=4 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
reach: read_slang -DFORMAL -DWP_FV_COVER -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
progress: read_slang -DFORMAL -DWP_FV_PROGRESS=49 -DWP_FV_GBUD=1 -DWP_FV_NO_RETRY -I. -G QW=2 -G NS=2 -G NST=3 -G FQ_W=2 -G RUN_W=2 --top wp_sched wp_sched_slot.v wp_sched_queue.v wp_sched_front.v wp_sched_reserve.v wp_sched_report.v wp_sched_pick.v wp_sched_store.v wp_sched.v wp_sched_fv.sv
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
rtl/wp_sched_front.v
rtl/wp_sched_reserve.v
rtl/wp_sched_report.v
rtl/wp_sched_pick.v
rtl/wp_sched_store.v
rtl/wp_sched.v
syn/formal/wp_sched_fv.sv
