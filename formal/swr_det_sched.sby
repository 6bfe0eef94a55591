# Window scheduler: one launch per window, in order, never onto a busy slot,
# every launched window completes, and the engines' launch from the queue head
# matches it. Bounded proof of depth 40 cycles with 4 slots,
# 6-step windows, up to 3 stalls a window and one item every 4 cycles.
[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 40

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang --top swr_det_sched_fv swr_pkg.sv swr_det_pkg.sv swr_det_sched.sv swr_det_sched_fv.sv
prep -top swr_det_sched_fv

[files]
../rtl/swr_pkg.sv
../rtl/swr_det_pkg.sv
../rtl/swr_det_sched.sv
swr_det_sched_fv.sv
