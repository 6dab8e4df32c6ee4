[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -I. wp_quiet.v wp_timing_loop.v wp_timing_loop_mutant.v timing_loop_acq_len.sv --top timing_loop_acq_len
prep -top timing_loop_acq_len

[files]
wp_defs.vh
wp_quiet.v
wp_timing_loop.v
wp_timing_loop_mutant.v
timing_loop_acq_len.sv
