# Command processor cut of two queues, load, dispatch and completion with four tags, driven
# freely with failed transfers and disables: no job with cont or more dispatched and no state
# block read while a job of its queue is in flight, and one record or discard per job, oldest
# first, in its reserved slot and with its job_id. The prove task is unbounded, by k-induction
# over the checks and the invariants that tie the harness to the RTL.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 22

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_INDUCTION abz_pkg.sv abz_ram_pkg.sv abz_cmd_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_ram_1r1w.sv abz_rr_arb.sv abz_cmd_queue.sv abz_cmd_sched.sv abz_cmd_dispatch.sv abz_crc32.sv abz_cmd_load.sv abz_cmd_cpl.sv abz_cmd_flight_formal.sv --top abz_cmd_flight_formal
cover: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_COVER abz_pkg.sv abz_ram_pkg.sv abz_cmd_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_ram_1r1w.sv abz_rr_arb.sv abz_cmd_queue.sv abz_cmd_sched.sv abz_cmd_dispatch.sv abz_crc32.sv abz_cmd_load.sv abz_cmd_cpl.sv abz_cmd_flight_formal.sv --top abz_cmd_flight_formal
prep -top abz_cmd_flight_formal
flatten
opt -full
memory_map
opt -full
splitcells
opt_clean

[files]
../../rtl/include/abz_assert.svh
../../rtl/pkg/abz_pkg.sv
../../rtl/prim/abz_ram_pkg.sv
../../rtl/cmd/abz_cmd_pkg.sv
abz_formal_pkg.sv
../../rtl/prim/abz_fifo.sv
../../rtl/prim/abz_ram_1r1w.sv
../../rtl/prim/abz_rr_arb.sv
../../rtl/cmd/abz_cmd_queue.sv
../../rtl/cmd/abz_cmd_sched.sv
../../rtl/cmd/abz_cmd_dispatch.sv
../../rtl/cksum/abz_crc32.sv
../../rtl/cmd/abz_cmd_load.sv
../../rtl/cmd/abz_cmd_cpl.sv
abz_cmd_flight_formal.sv
