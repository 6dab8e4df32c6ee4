[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. --top wp_det_jobs wp_det_jobs.v wp_det_jobs_fv.sv
prep -top wp_det_jobs
flatten
opt -full
memory_map -formal
opt -fast
setundef -anyseq

[files]
rtl/wp_defs.vh
rtl/wp_det_jobs.v
syn/formal/wp_det_jobs_fv.sv
