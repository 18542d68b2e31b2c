# Command processor: one completion record per job, in its reserved CQ slot and in slot
# order, and no job with cont or more leaving a queue that has a job in flight, at full size
# with two queues of four-entry rings, bounded at depth 27
[options]
mode bmc
depth 27

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS -DFORMAL -DFORMAL_RECORD abz_pkg.sv abz_ram_pkg.sv abz_cmd_pkg.sv abz_formal_pkg.sv abz_fifo.sv abz_ram_1r1w.sv abz_rr_arb.sv abz_cmd_regs.sv abz_cmd_queue.sv abz_cmd_fetch.sv abz_crc32.sv abz_cmd_load.sv abz_cmd_sched.sv abz_cmd_dispatch.sv abz_cmd_cpl.sv abz_cmd.sv abz_formal_reply.sv abz_cmd_formal.sv --top abz_cmd_formal
prep -top abz_cmd_formal
flatten
opt -full
memory_map
opt -full

[files]
../../rtl/include/abz_assert.svh
../../rtl/pkg/abz_pkg.sv
../../rtl/prim/abz_ram_pkg.sv
../../rtl/cmd/abz_cmd_pkg.sv
abz_formal_pkg.sv
../../rtl/prim/abz_fifo.sv
../../rtl/prim/abz_ram_1r1w.sv
../../rtl/prim/abz_rr_arb.sv
../../rtl/cmd/abz_cmd_regs.sv
../../rtl/cmd/abz_cmd_queue.sv
../../rtl/cmd/abz_cmd_fetch.sv
../../rtl/cksum/abz_crc32.sv
../../rtl/cmd/abz_cmd_load.sv
../../rtl/cmd/abz_cmd_sched.sv
../../rtl/cmd/abz_cmd_dispatch.sv
../../rtl/cmd/abz_cmd_cpl.sv
../../rtl/cmd/abz_cmd.sv
abz_formal_reply.sv
abz_cmd_formal.sv
