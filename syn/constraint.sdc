# Timing constraints for ASAP7 (ps)

set clk_period 3000

# Port budgets: a third of the cycle for logic outside the block on each side
set in_delay_max 1000
set in_delay_min 100
set out_delay_max 1000
set out_delay_min 50

# Clock
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Clock of the registers beyond the ports
# They sit on the same balanced tree as the block's own registers, so the port delays refer to a
# virtual clock whose source latency is the block's clock insertion delay, the latest figure for
# setup and the earliest for hold. The same figure is the ideal latency of clk_i, which holds
# until the flow propagates the clock after its clock tree stage. A design without a figure is
# timed against an ideal clock at both ends. The sign-off report times each corner again with
# its own figure.
# Insertion delays in ps at WC and BC, the mean clock arrival at the register and macro clock
# pins after the clock tree stage of the block's own layout (make pnr-latency), each with the
# commit it was measured at. A block laid out at parameters (PNR_PARAMS) is keyed by its module
# and those parameters, and a line keyed by the module alone holds for any parameters.
set insertion_delay [dict create]
# abz_cksum: make pnr-latency at c572e05
dict set insertion_delay abz_cksum {115 75}
# abz_cmd_cpl: make pnr-latency at 84cc615
dict set insertion_delay abz_cmd_cpl {356 246}
# abz_cmd_fetch: make pnr-latency at fbad627
dict set insertion_delay abz_cmd_fetch {330 228}
# abz_cmd_queue: make pnr-latency at 4305f70
dict set insertion_delay abz_cmd_queue {127 68}
# abz_enc_ctrl: make pnr-latency at 71971bd
dict set insertion_delay abz_enc_ctrl {215 136}
# abz_enc_pack: make pnr-latency at 39edd83
dict set insertion_delay abz_enc_pack {283 186}
# abz_huff_hdr: make pnr-latency at bd095d9
dict set insertion_delay abz_huff_hdr {148 93}
# abz_huff_pass: make pnr-latency at 7938fbb
dict set insertion_delay abz_huff_pass {239 162}
# abz_inf_dtab: make pnr-latency at 2b4c847
dict set insertion_delay abz_inf_dtab {160 104}
# abz_inf_frame: make pnr-latency at 2b4c847
dict set insertion_delay abz_inf_frame {88 48}
# abz_inf_src: make pnr-latency at 0186a47
dict set insertion_delay abz_inf_src {133 82}
# abz_integrity: make pnr-latency at 0186a47
dict set insertion_delay abz_integrity {123 67}
# abz_lz_hash: make pnr-latency at bb8fab3
dict set insertion_delay abz_lz_hash {123 80}
# abz_lz_outq: make pnr-latency at 8d815a4
dict set insertion_delay abz_lz_outq {232 149}
# abz_lz_select: make pnr-latency at c35c2c0
dict set insertion_delay abz_lz_select {136 76}
# abz_lz_table at TableRows 128 TableBanks 4: make pnr-latency at 7dde25e
dict set insertion_delay {abz_lz_table TableRows 128 TableBanks 4} {293 194}
# abz_lz_unpack: make pnr-latency at ed74be6
dict set insertion_delay abz_lz_unpack {155 86}
# abz_lz_window_lane: make pnr-latency at 27e96e0
dict set insertion_delay abz_lz_window_lane {510 372}
# abz_ram_1r1w at Width 19 Depth 512: make pnr-latency at 7ed66ff
dict set insertion_delay {abz_ram_1r1w Width 19 Depth 512} {154 105}
# abz_ram_1r1w at Width 64 Depth 128: make pnr-latency at 381d799
dict set insertion_delay {abz_ram_1r1w Width 64 Depth 128} {102 62}
# abz_rr_arb at N 7: make pnr-latency at e8d7e19
dict set insertion_delay {abz_rr_arb N 7} {50 25}
# abz_tok_hist: make pnr-latency at 2c2885f
dict set insertion_delay abz_tok_hist {387 266}
set design [current_design]
set variant $design
if {[info exists ::env(VERILOG_TOP_PARAMS)] && $::env(VERILOG_TOP_PARAMS) ne ""} {
  set variant "$design $::env(VERILOG_TOP_PARAMS)"
}

# Take the line of the block at its parameters, or else the line of its module
set ::abz_insertion {0 0}
foreach key [list $variant $design] {
  if {[dict exists $insertion_delay $key]} {
    set ::abz_insertion [dict get $insertion_delay $key]
    break
  }
}
lassign $::abz_insertion insertion_wc insertion_bc
create_clock -name vclk_i -period $clk_period
set_clock_latency -source -max $insertion_wc [get_clocks vclk_i]
set_clock_latency -source -min $insertion_bc [get_clocks vclk_i]
set_clock_latency -max $insertion_wc [get_clocks clk_i]
set_clock_latency -min $insertion_bc [get_clocks clk_i]

# Inputs and outputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock vclk_i -max $in_delay_max $data_inputs
set_input_delay -clock vclk_i -min $in_delay_min $data_inputs
set_output_delay -clock vclk_i -max $out_delay_max [all_outputs]
set_output_delay -clock vclk_i -min $out_delay_min [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Sub-block budgets
# A block laid out apart from its unit takes the budget of each port group from the buffered
# netlist of a whole-engine run (make synth-budgets), the packer, copier, hash and selection from
# the run at b672a3b and the other blocks from the run at 76618b8. An input delay is the latest
# arrival at WC and the earliest at BC where the group is driven outside the block. An output
# delay leaves the earliest setup required time at WC and the latest hold required time of either
# corner. Each is rounded to 10 ps against the block. A port not named keeps the default budget.
# The sections of the blocks from the run at 76618b8 are copied as make synth-budgets prints them
# in budgets.log, with their combinational paths timed by syn/budget_ports.tcl.
proc set_port_budget {name max min} {
  set ports [get_ports $name]
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set_input_delay -clock vclk_i -max $max $ports
    set_input_delay -clock vclk_i -min $min $ports
  } else {
    set_output_delay -clock vclk_i -max $max $ports
    set_output_delay -clock vclk_i -min $min $ports
  }
}

switch [current_design] {
  abz_enc_pack {
    # in_i: latest in_i[270] from u_deflate/u_enc/gain120902, after the code assembly registers
    set_port_budget in_i 140 40
    # in_valid_i: latest from u_deflate/u_enc/u_pipe/_66152_
    set_port_budget in_valid_i 120 40
    # flush_i: latest flush_i[73] from u_deflate/u_enc/_12829_, the flush-info FIFO output
    set_port_budget flush_i 410 70
    # beat_ready_i: latest from u_verify/_14433_, the verify tap ahead of the write engine
    set_port_budget beat_ready_i 1190 90
    # done_ready_i: latest from u_verify/_14430_
    set_port_budget done_ready_i 830 70
    # flush_ready_o: earliest required at u_deflate/u_enc/gain56111, the flush-info FIFO pop
    set_port_budget flush_ready_o 240 -10
    # beat_o: earliest required beat_o[9] at u_verify/gain110324
    set_port_budget beat_o 1220 20
    # beat_valid_o: earliest required at gain70934 of the engine top
    set_port_budget beat_valid_o 1090 40
    # out_count_o: earliest required out_count_o[2] at u_deflate/u_enc/_19758_, the issue limit
    set_port_budget out_count_o 1230 80
    # done_o: earliest required done_o[137] at u_verify/gain59744
    set_port_budget done_o 730 -10
    # done_valid_o: earliest required at u_verify/_07233_
    set_port_budget done_valid_o 540 20
    # done_count_o: earliest required done_count_o[2] at u_deflate/u_enc/_19742_
    set_port_budget done_count_o 1130 50
    # flush_valid_i reaches only assertions, so it keeps the default budget. The path from
    # in_valid_i and in_i to flush_ready_o is combinational and gets the 2,620 ps these leave.
  }
  abz_inf_copy {
    # tok_i: latest tok_i[90] from u_inflate/u_dec/_11778_, the decoder's token register
    set_port_budget tok_i 470 80
    # tok_valid_i: latest from u_inflate/u_dec/_11714_
    set_port_budget tok_valid_i 220 60
    # chunk_ready_i: latest from u_inflate/_10302_, the output merge of the decompressor
    set_port_budget chunk_ready_i 1800 60
    # hist_ecc_inj_i: latest hist_ecc_inj_i[0] from u_integrity/_1857_
    set_port_budget hist_ecc_inj_i 110 40
    # tok_ready_o: earliest required at u_inflate/u_dec/_11717_, the decoder's token pop
    set_port_budget tok_ready_o 200 10
    # chunk_o: earliest required chunk_o[111] at u_inflate/gain6727
    set_port_budget chunk_o 1410 0
    # chunk_valid_o: earliest required at u_inflate/_05193_
    set_port_budget chunk_valid_o 480 50
    # hist_ecc_evt_o: earliest required hist_ecc_evt_o[1] at u_integrity/gain2029
    set_port_budget hist_ecc_evt_o 260 0
    # The paths from tok_valid_i and tok_i to tok_ready_o (2,330 ps left) and from chunk_ready_i
    # to tok_ready_o (1,000 ps) and to hist_ecc_evt_o (940 ps) are combinational.
  }
  abz_lz_hash {
    # hash_ctl_i: latest hash_ctl_i[56] from u_deflate/u_lz_match/_06509_, the stage register
    set_port_budget hash_ctl_i 130 40
    # next_ctl_i: latest next_ctl_i[69] from u_deflate/u_lz_match/_06647_
    set_port_budget next_ctl_i 130 40
    # adv_i: latest from u_deflate/u_lz_match/gain46666, the pipeline advance
    set_port_budget adv_i 550 120
    # lane_req_o: earliest required lane_req_o[90] at u_deflate/u_lz_match/gain37933
    set_port_budget lane_req_o 810 0
    # bank_req_o: earliest required bank_req_o[261] at u_deflate/u_lz_match/u_table/_127391_
    set_port_budget bank_req_o 300 -20
  }
  abz_lz_select {
    # cmp_ctl_i: latest cmp_ctl_i[134] from u_deflate/u_lz_match/_05514_, the stage register
    set_port_budget cmp_ctl_i 120 40
    # sel_ctl_i: latest sel_ctl_i[135] from u_deflate/u_lz_match/_05504_
    set_port_budget sel_ctl_i 130 40
    # out_ctl_i: latest out_ctl_i[135] from u_deflate/u_lz_match/_05493_
    set_port_budget out_ctl_i 130 40
    # len_i: latest len_i[82] from u_deflate/u_lz_match/u_window/_27257_, the compare register
    set_port_budget len_i 130 40
    # cont_i: latest from u_deflate/u_lz_match/u_window/_27073_
    set_port_budget cont_i 110 40
    # ecc_err_i: latest from u_deflate/u_lz_match/u_window/_27074_
    set_port_budget ecc_err_i 110 40
    # adv_i: latest from u_deflate/u_lz_match/gain46666, the pipeline advance
    set_port_budget adv_i 550 120
    # cmp_cut_o: earliest required at u_deflate/u_lz_match/u_window/_28219_
    set_port_budget cmp_cut_o 910 130
    # cont_o: earliest required cont_o[47] at u_deflate/u_lz_match/u_window/_27452_
    set_port_budget cont_o 680 0
    # grp_o: earliest required grp_o[91] at u_deflate/u_lz_match/gain37866
    set_port_budget grp_o 440 -50
    # grp_push_o: earliest required at u_deflate/u_lz_match/u_outq.u_grp_fifo/_2457_
    set_port_budget grp_push_o 390 20
    # len_o: earliest required len_o[1] at u_deflate/u_lz_match/gain28837
    set_port_budget len_o 180 20
    # len_push_o: earliest required at u_deflate/u_lz_match/_06721_
    set_port_budget len_push_o 320 30
    # Every output depends combinationally on the stage inputs, and grp_o passes out_ctl_i's tag
    # straight through. cmp_ctl_i to cmp_cut_o is left 1,970 ps, adv_i to grp_push_o 2,060 ps
    # and the other paths at least 2,190 ps (sel_ctl_i and len_i to cont_o).
  }
  abz_dma_rd_chan {
    # ar_gnt_i: latest ar_gnt_i from _1738_
    set_port_budget ar_gnt_i 1350 80
    # ar_o: earliest required ar_o[0] at _0997_
    set_port_budget ar_o 140 30
    # ar_req_o: earliest required ar_req_o at u_dma_rd.u_arb/_303_
    set_port_budget ar_req_o 1150 20
    # ext_abandon_o: earliest required ext_abandon_o at u_dma_rd.u_csrc.u_walk/_3511_
    set_port_budget ext_abandon_o 100 20
    # ext_i: latest ext_i[8] from gain111477
    set_port_budget ext_i 130 40
    # ext_ready_o: earliest required ext_ready_o at u_dma_rd.u_csrc.u_walk/_1781_
    set_port_budget ext_ready_o 600 10
    # ext_valid_i: latest ext_valid_i from u_dma_rd.u_csrc.u_walk/_3508_
    set_port_budget ext_valid_i 150 50
    # idle_o: earliest required idle_o at _1777_
    set_port_budget idle_o 270 20
    # out_o: earliest required out_o[8] at gain111504
    set_port_budget out_o 330 10
    # out_ready_i: latest out_ready_i from u_deflate/u_lz_match/u_unpack/_2600_
    set_port_budget out_ready_i 190 50
    # out_valid_o: earliest required out_valid_o at u_deflate/u_lz_match/u_unpack/_4221_
    set_port_budget out_valid_o 330 50
    # r_valid_i: latest r_valid_i from _1763_
    set_port_budget r_valid_i 1150 90
    # abort_i, r_data_i, r_err_i meet only engine ports or constants, so the default budget stays
  }
  abz_dma_sg_walk {
    # ar_gnt_i: latest ar_gnt_i from _1736_
    set_port_budget ar_gnt_i 1400 80
    # ar_o: earliest required ar_o[1] at _1807_
    set_port_budget ar_o 150 30
    # ar_req_o: earliest required ar_req_o at u_dma_rd.u_arb/_265_
    set_port_budget ar_req_o 1200 50
    # ext_o: earliest required ext_o[24] at u_dma_rd.u_csrc.u_data/_2677_
    set_port_budget ext_o 770 -30
    # ext_ready_i: latest ext_ready_i from u_dma_rd.u_csrc.u_data/_2670_
    set_port_budget ext_ready_i 420 70
    # ext_valid_o: earliest required ext_valid_o at u_dma_rd.u_csrc.u_data/_2671_
    set_port_budget ext_valid_o 550 0
    # idle_o: earliest required idle_o at _1778_
    set_port_budget idle_o 280 30
    # r_err_i: latest r_err_i from gain120805
    set_port_budget r_err_i 1110 140
    # r_valid_i: latest r_valid_i from _1760_
    set_port_budget r_valid_i 1120 70
    # req_i: latest req_i[31] from u_cmd.u_dispatch/_12891_
    set_port_budget req_i 160 40
    # req_ready_o: earliest required req_ready_o at u_cmd.u_dispatch/_12638_
    set_port_budget req_ready_o 70 -10
    # req_valid_i: latest req_valid_i from u_cmd.u_dispatch/_06387_
    set_port_budget req_valid_i 130 50
    # stop_i: latest stop_i from u_dma_rd.u_csrc.u_data/_4295_
    set_port_budget stop_i 390 50
    # r_data_i meets only engine ports or constants, so the default budget stays
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # ext_ready_i to req_ready_o 122 of 2510 ps, req_i to req_ready_o 283 of 2770 ps
  }
  abz_cmd_cpl {
    # alloc_i: latest alloc_i[80] from u_cmd.u_dispatch/_12872_
    set_port_budget alloc_i 1270 60
    # alloc_valid_i: latest alloc_valid_i from gain29421
    set_port_budget alloc_valid_i 670 180
    # cdone_i: latest cdone_i[130] from u_verify/_08012_
    set_port_budget cdone_i 890 80
    # cdone_ready_o: earliest required cdone_ready_o at u_verify/_14428_
    set_port_budget cdone_ready_o 280 0
    # cdone_valid_i: latest cdone_valid_i from u_verify/_14422_
    set_port_budget cdone_valid_i 660 60
    # cfg_i: latest cfg_i[1105] from u_cmd.u_regs/_10103_
    set_port_budget cfg_i 120 40
    # cwr_done_i: latest cwr_done_i[40] from gain99372
    set_port_budget cwr_done_i 160 40
    # cwr_done_ready_o: earliest required cwr_done_ready_o at u_dma_wr/u_cout/_15852_
    set_port_budget cwr_done_ready_o 580 10
    # cwr_done_valid_i: latest cwr_done_valid_i from u_dma_wr/u_cout/_10123_
    set_port_budget cwr_done_valid_i 130 50
    # ddone_i: latest ddone_i[133] from u_verify/_14901_
    set_port_budget ddone_i 370 60
    # ddone_ready_o: earliest required ddone_ready_o at u_verify/_07157_
    set_port_budget ddone_ready_o 260 30
    # ddone_valid_i: latest ddone_valid_i from u_verify/_14419_
    set_port_budget ddone_valid_i 290 60
    # discard_o: earliest required discard_o[7] at u_cmd.g_queue[7].g_present.u_queue/_3138_
    set_port_budget discard_o 360 10
    # dwr_done_i: latest dwr_done_i[43] from gain99434
    set_port_budget dwr_done_i 150 40
    # dwr_done_ready_o: earliest required dwr_done_ready_o at u_dma_wr/g_dout.u_dout/_16312_
    set_port_budget dwr_done_ready_o 570 10
    # dwr_done_valid_i: latest dwr_done_valid_i from u_dma_wr/g_dout.u_dout/_10352_
    set_port_budget dwr_done_valid_i 120 40
    # idle_o: earliest required idle_o at _1781_
    set_port_budget idle_o 100 0
    # jobs_o: earliest required jobs_o[28] at u_cmd.g_queue[5].g_present.u_queue/_3298_
    set_port_budget jobs_o 1450 60
    # rec_busy_o: earliest required rec_busy_o[7] at u_cmd.g_queue[7].g_present.u_queue/_2337_
    set_port_budget rec_busy_o 830 170
    # rec_done_i: latest rec_done_i[41] from u_dma_wr/g_rec.u_rec/_10362_
    set_port_budget rec_done_i 120 40
    # rec_done_ready_o: earliest required rec_done_ready_o at u_dma_wr/g_rec.u_rec/_16312_
    set_port_budget rec_done_ready_o 570 10
    # rec_done_valid_i: latest rec_done_valid_i from u_dma_wr/g_rec.u_rec/_10352_
    set_port_budget rec_done_valid_i 130 40
    # rec_fail_o: earliest required rec_fail_o[5] at u_cmd.g_queue[5].g_present.u_queue/_3004_
    set_port_budget rec_fail_o 330 50
    # rec_fail_slot_o: earliest required rec_fail_slot_o[15] at
    # u_cmd.g_queue[3].g_present.u_queue/_3027_
    set_port_budget rec_fail_slot_o 130 30
    # rec_mode_i: latest rec_mode_i[4] from u_cmd.g_queue[2].g_present.u_queue/_1928_
    set_port_budget rec_mode_i 190 50
    # rec_o: earliest required rec_o[65] at gain59209
    set_port_budget rec_o 490 0
    # rec_ok_o: earliest required rec_ok_o[5] at u_cmd.g_queue[5].g_present.u_queue/gain46291
    set_port_budget rec_ok_o 720 30
    # rec_ready_i: latest rec_ready_i from u_dma_wr/g_rec.u_rec/_20759_
    set_port_budget rec_ready_i 1070 70
    # rec_req_o: earliest required rec_req_o[53] at u_dma_wr/g_rec.u_rec/_20929_
    set_port_budget rec_req_o 130 0
    # rec_req_ready_i: latest rec_req_ready_i from u_dma_wr/g_rec.u_rec/_16310_
    set_port_budget rec_req_ready_i 220 70
    # rec_req_valid_o: earliest required rec_req_valid_o at u_dma_wr/g_rec.u_rec/_16309_
    set_port_budget rec_req_valid_o 330 10
    # rec_valid_o: earliest required rec_valid_o at u_dma_wr/g_rec.u_rec/_15312_
    set_port_budget rec_valid_o 970 30
    # tags_free_o: earliest required tags_free_o[3] at gain120469
    set_port_budget tags_free_o 1540 -10
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # rec_done_i to discard_o 513 of 2520 ps, rec_done_i to rec_fail_o 528 of 2550 ps, rec_done_i to
    # rec_fail_slot_o 375 of 2750 ps, rec_done_i to rec_ok_o 431 of 2160 ps
  }
  abz_cmd_dispatch {
    # alloc_o: earliest required alloc_o[82] at gain10714
    set_port_budget alloc_o 480 -40
    # alloc_valid_o: earliest required alloc_valid_o at gain29421
    set_port_budget alloc_valid_o 510 -20
    # cdst_req_o: earliest required cdst_req_o[12] at u_dma_wr/u_cout/_20430_
    set_port_budget cdst_req_o 750 0
    # cdst_req_ready_i: latest cdst_req_ready_i from u_dma_wr/u_cout/_15850_
    set_port_budget cdst_req_ready_i 570 80
    # cdst_req_valid_o: earliest required cdst_req_valid_o at u_dma_wr/u_cout/_20308_
    set_port_budget cdst_req_valid_o 580 10
    # cjob_o: earliest required cjob_o[38] at u_verify/_09372_
    set_port_budget cjob_o 230 0
    # cjob_ready_i: latest cjob_ready_i from u_verify/_14435_
    set_port_budget cjob_ready_i 250 70
    # cjob_valid_o: earliest required cjob_valid_o at u_verify/_07171_
    set_port_budget cjob_valid_o 420 20
    # csrc_req_o: earliest required csrc_req_o[33] at u_dma_rd.u_csrc.u_walk/_2061_
    set_port_budget csrc_req_o 730 0
    # csrc_req_ready_i: latest csrc_req_ready_i from u_dma_rd.u_csrc.u_walk/_3521_
    set_port_budget csrc_req_ready_i 570 70
    # csrc_req_valid_o: earliest required csrc_req_valid_o at u_dma_rd.u_csrc.u_walk/_2067_
    set_port_budget csrc_req_valid_o 530 10
    # ddst_req_o: earliest required ddst_req_o[12] at u_dma_wr/g_dout.u_dout/_20888_
    set_port_budget ddst_req_o 750 0
    # ddst_req_ready_i: latest ddst_req_ready_i from u_dma_wr/g_dout.u_dout/_16310_
    set_port_budget ddst_req_ready_i 590 80
    # ddst_req_valid_o: earliest required ddst_req_valid_o at u_dma_wr/g_dout.u_dout/_20762_
    set_port_budget ddst_req_valid_o 580 10
    # dispatch_o: earliest required dispatch_o[3] at u_cmd.g_queue[3].g_present.u_queue/_2890_
    set_port_budget dispatch_o 390 30
    # dispatch_ok_i: latest dispatch_ok_i[3] from u_cmd.g_queue[3].g_present.u_queue/_3300_
    set_port_budget dispatch_ok_i 270 60
    # djob_o: earliest required djob_o[64] at u_verify/_07367_
    set_port_budget djob_o 570 30
    # djob_ready_i: latest djob_ready_i from u_verify/_14438_
    set_port_budget djob_ready_i 370 70
    # djob_valid_o: earliest required djob_valid_o at u_verify/_07062_
    set_port_budget djob_valid_o 760 20
    # dsrc_req_o: earliest required dsrc_req_o[12] at u_dma_rd.g_dsrc.u_dsrc.u_walk/u_list/_2913_
    set_port_budget dsrc_req_o 710 0
    # dsrc_req_ready_i: latest dsrc_req_ready_i from u_dma_rd.g_dsrc.u_dsrc.u_walk/_3521_
    set_port_budget dsrc_req_ready_i 440 70
    # dsrc_req_valid_o: earliest required dsrc_req_valid_o at u_dma_rd.g_dsrc.u_dsrc.u_walk/_2067_
    set_port_budget dsrc_req_valid_o 540 10
    # head_i: latest head_i[557] from gain120445
    set_port_budget head_i 140 40
    # idle_o: earliest required idle_o at _1781_
    set_port_budget idle_o 100 0
    # resv_phase_i: latest resv_phase_i[5] from u_cmd.g_queue[5].g_present.u_queue/_1702_
    set_port_budget resv_phase_i 120 40
    # resv_slot_i: latest resv_slot_i[81] from u_cmd.g_queue[5].g_present.u_queue/_1785_
    set_port_budget resv_slot_i 160 40
    # sq_next_i: latest sq_next_i[15] from u_cmd.g_queue[0].g_present.u_queue/_3302_
    set_port_budget sq_next_i 630 60
    # tags_free_i: latest tags_free_i[5] from gain120467
    set_port_budget tags_free_i 130 40
    # weight_i: latest weight_i[46] from u_cmd.u_regs/_10229_
    set_port_budget weight_i 120 40
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # dispatch_ok_i to alloc_valid_o 348 of 2220 ps, tags_free_i to alloc_o 1035 of 2390 ps,
    # tags_free_i to alloc_valid_o 441 of 2360 ps, tags_free_i to dispatch_o 966 of 2480 ps
  }
  abz_cmd_fetch {
    # cfg_i: latest cfg_i[1199] from u_cmd.u_regs/_10196_
    set_port_budget cfg_i 120 40
    # done_o: earliest required done_o[7] at u_cmd.g_queue[7].g_present.u_queue/_2988_
    set_port_budget done_o 400 10
    # err_o: earliest required err_o at gain70327
    set_port_budget err_o 420 50
    # head_o: earliest required head_o[1672] at u_cmd.u_dispatch/_07196_
    set_port_budget head_o 1330 0
    # idle_o: earliest required idle_o at _1781_
    set_port_budget idle_o 100 0
    # idx_i: latest idx_i[77] from u_cmd.g_queue[4].g_present.u_queue/_1857_
    set_port_budget idx_i 150 40
    # issue_o: earliest required issue_o[4] at u_cmd.g_queue[4].g_present.u_queue/_3309_
    set_port_budget issue_o 60 0
    # sqe_i: latest sqe_i[8] from gain111789
    set_port_budget sqe_i 140 40
    # sqe_ready_o: earliest required sqe_ready_o at u_dma_rd.g_sqe.u_sqe/_4594_
    set_port_budget sqe_ready_o 720 40
    # sqe_req_o: earliest required sqe_req_o[23] at u_dma_rd.g_sqe.u_sqe/_2881_
    set_port_budget sqe_req_o 710 0
    # sqe_req_ready_i: latest sqe_req_ready_i from u_dma_rd.g_sqe.u_sqe/_2893_
    set_port_budget sqe_req_ready_i 280 70
    # sqe_req_valid_o: earliest required sqe_req_valid_o at u_dma_rd.g_sqe.u_sqe/_2894_
    set_port_budget sqe_req_valid_o 560 50
    # sqe_valid_i: latest sqe_valid_i from u_dma_rd.g_sqe.u_sqe/_5103_
    set_port_budget sqe_valid_i 200 50
    # want_i: latest want_i[7] from u_cmd.g_queue[7].g_present.u_queue/_3297_
    set_port_budget want_i 320 60
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # sqe_i to done_o 293 of 2460 ps, sqe_i to err_o 275 of 2440 ps, sqe_valid_i to done_o 294 of
    # 2400 ps, want_i to issue_o 458 of 2620 ps
  }
  abz_cmd_regs {
    # axi_idle_i: latest axi_idle_i from _1779_
    set_port_budget axi_idle_i 640 50
    # ecc_corr_cnt_i: latest ecc_corr_cnt_i[88] from u_integrity/_1044_
    set_port_budget ecc_corr_cnt_i 160 40
    # ecc_inj_arm_o: earliest required ecc_inj_arm_o[5] at u_integrity/_1826_
    set_port_budget ecc_inj_arm_o 80 0
    # ecc_inj_dual_o: earliest required ecc_inj_dual_o at u_integrity/_1818_
    set_port_budget ecc_inj_dual_o 90 0
    # ecc_uncorr_cnt_i: latest ecc_uncorr_cnt_i[88] from u_integrity/_0950_
    set_port_budget ecc_uncorr_cnt_i 150 40
    # engine_enable_o: earliest required engine_enable_o at gain110153
    set_port_budget engine_enable_o 1410 20
    # irq_i: latest irq_i[1] from u_cmd.g_queue[1].g_present.u_queue/_1697_
    set_port_budget irq_i 100 40
    # q_cfg_o: earliest required q_cfg_o[1235] at u_cmd.u_dispatch/_06992_
    set_port_budget q_cfg_o 1120 10
    # q_stat_i: latest q_stat_i[244] from u_cmd.g_queue[1].g_present.u_queue/_3410_
    set_port_budget q_stat_i 310 40
    # quiescent_i: latest quiescent_i from _0907_
    set_port_budget quiescent_i 100 40
    # reg_evt_o: earliest required reg_evt_o[3] at gain86859
    set_port_budget reg_evt_o 900 20
    # s_axil_araddr_i, s_axil_arready_o, s_axil_arvalid_i, s_axil_awaddr_i, s_axil_awready_o,
    # s_axil_awvalid_i, s_axil_bready_i, s_axil_bresp_o, s_axil_bvalid_o, s_axil_rdata_o,
    # s_axil_rready_i, s_axil_rresp_o, s_axil_rvalid_o, s_axil_wdata_i, s_axil_wready_o,
    # s_axil_wstrb_i, s_axil_wvalid_i meet only engine ports or constants, so the default budget
    # stays
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # q_stat_i to reg_evt_o 303 of 1790 ps
  }
  abz_enc_ctrl {
    # bank_info_i: latest bank_info_i[204] from u_deflate/u_enc/gain120373
    set_port_budget bank_info_i 130 40
    # cb_full_i: latest cb_full_i[0] from u_deflate/u_enc/_12560_
    set_port_budget cb_full_i 160 50
    # eob_code_i: latest eob_code_i[32] from u_deflate/u_enc/_11897_
    set_port_budget eob_code_i 120 40
    # flush_o: earliest required flush_o[106] at u_deflate/u_enc/_18952_
    set_port_budget flush_o 90 10
    # flush_push_o: earliest required flush_push_o at u_deflate/u_enc/_12549_
    set_port_budget flush_push_o 400 20
    # flush_room_i: latest flush_room_i from u_deflate/u_enc/_19750_
    set_port_budget flush_room_i 290 60
    # hdr_rd_addr_o: earliest required hdr_rd_addr_o[2] at u_deflate/u_enc/gain110094
    set_port_budget hdr_rd_addr_o 100 -40
    # hdr_rd_en_o: earliest required hdr_rd_en_o at u_deflate/u_enc/gain15238
    set_port_budget hdr_rd_en_o 140 -40
    # issue_o: earliest required issue_o at u_deflate/u_enc/gain14139
    set_port_budget issue_o 270 0
    # issue_ok_i: latest issue_ok_i from u_deflate/u_enc/_19768_
    set_port_budget issue_ok_i 320 60
    # item_o: earliest required item_o[61] at u_deflate/u_enc/u_pipe/_37476_
    set_port_budget item_o 770 0
    # item_valid_o: earliest required item_valid_o at u_deflate/u_enc/u_pipe/_33083_
    set_port_budget item_valid_o 390 -20
    # match_free_ptr_o: earliest required match_free_ptr_o[12] at
    # u_deflate/u_tok_buf/match_free_q[12]$_DFF_PN0_
    set_port_budget match_free_ptr_o 40 -20
    # match_rd_addr_o: earliest required match_rd_addr_o[9] at
    # u_deflate/u_tok_buf/u_match_ring.u_ram/_38037_
    set_port_budget match_rd_addr_o 380 -10
    # match_rd_data_i: latest match_rd_data_i[81] from u_deflate/u_tok_buf/u_match_ring.u_dec/_1123_
    set_port_budget match_rd_data_i 1260 80
    # match_rd_en_o: earliest required match_rd_en_o at
    # u_deflate/u_tok_buf/u_match_ring.u_ram/_38032_
    set_port_budget match_rd_en_o 330 -20
    # match_rd_uncorr_i: latest match_rd_uncorr_i from u_deflate/u_tok_buf/_6594_
    set_port_budget match_rd_uncorr_i 1240 50
    # raw_free_ptr_o: earliest required raw_free_ptr_o[4] at
    # u_deflate/u_tok_buf/raw_free_q[4]$_DFF_PN0_
    set_port_budget raw_free_ptr_o 50 -20
    # raw_rd_addr_o: earliest required raw_rd_addr_o[8] at
    # u_deflate/u_tok_buf/u_raw_ring.u_ram/_31411_
    set_port_budget raw_rd_addr_o 340 -10
    # raw_rd_en_o: earliest required raw_rd_en_o at u_deflate/u_tok_buf/u_raw_ring.u_ram/_31404_
    set_port_budget raw_rd_en_o 290 -20
    # release_bank_o: earliest required release_bank_o at u_deflate/u_enc/gain86559
    set_port_budget release_bank_o 170 -10
    # release_valid_o: earliest required release_valid_o at u_deflate/u_enc/gain78048
    set_port_budget release_valid_o 260 0
    # sum_i: latest sum_i[93] from u_deflate/_4730_
    set_port_budget sum_i 490 80
    # sum_ready_o: earliest required sum_ready_o at u_deflate/_4190_
    set_port_budget sum_ready_o 190 10
    # sum_valid_i: latest sum_valid_i from u_deflate/_4189_
    set_port_budget sum_valid_i 200 60
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # flush_room_i to flush_push_o 69 of 2310 ps, flush_room_i to hdr_rd_en_o 287 of 2570 ps,
    # flush_room_i to issue_o 352 of 2440 ps, flush_room_i to sum_ready_o 94 of 2520 ps, issue_ok_i
    # to flush_push_o 109 of 2280 ps, issue_ok_i to hdr_rd_en_o 327 of 2540 ps, issue_ok_i to
    # issue_o 391 of 2410 ps, issue_ok_i to raw_rd_en_o 362 of 2390 ps, issue_ok_i to sum_ready_o
    # 133 of 2490 ps, sum_i to flush_o 22 of 2420 ps, sum_valid_i to flush_push_o 69 of 2400 ps,
    # sum_valid_i to hdr_rd_en_o 295 of 2660 ps, sum_valid_i to issue_o 359 of 2530 ps, sum_valid_i
    # to sum_ready_o 93 of 2610 ps
  }
  abz_enc_pipe {
    # dist_i: latest dist_i[985] from u_deflate/u_enc/_10522_
    set_port_budget dist_i 120 40
    # hdr_rd_data_i: latest hdr_rd_data_i[62] from u_deflate/u_enc/g_hdr[0].u_hdr_words/_158_
    set_port_budget hdr_rd_data_i 250 60
    # item_i: latest item_i[187] from u_deflate/u_enc/u_ctrl/_7420_
    set_port_budget item_i 170 40
    # item_valid_i: latest item_valid_i from u_deflate/u_enc/u_ctrl/_3736_
    set_port_budget item_valid_i 110 40
    # lane_rd_addr_o: earliest required lane_rd_addr_o[70] at u_deflate/u_enc/gain119973
    set_port_budget lane_rd_addr_o 190 -30
    # lane_rd_data_i: latest lane_rd_data_i[151] from u_deflate/u_enc/g_lane[7].u_lit_table/_392_
    set_port_budget lane_rd_data_i 340 60
    # lane_rd_en_o: earliest required lane_rd_en_o[7] at u_deflate/u_enc/g_lane[7].u_lit_table/_378_
    set_port_budget lane_rd_en_o 170 -20
    # ll_hi_i: latest ll_hi_i[398] from u_deflate/u_enc/_10330_
    set_port_budget ll_hi_i 120 40
    # pack_o: earliest required pack_o[2] at u_deflate/u_enc/gain120142
    set_port_budget pack_o 1030 10
    # pack_valid_o: earliest required pack_valid_o at u_deflate/u_enc/u_pack/_09325_
    set_port_budget pack_valid_o 660 10
    # raw_rd_data_i: latest raw_rd_data_i[208] from u_deflate/u_tok_buf/u_raw_ring.u_dec/_2060_
    set_port_budget raw_rd_data_i 1180 90
    # raw_rd_uncorr_i: latest raw_rd_uncorr_i from u_deflate/u_tok_buf/_6601_
    set_port_budget raw_rd_uncorr_i 1130 60
  }
  abz_lz_table {
    # adv_i: latest adv_i from u_deflate/u_lz_match/gain45063
    set_port_budget adv_i 550 100
    # arb_ctl_i: latest arb_ctl_i[132] from u_deflate/u_lz_match/_05556_
    set_port_budget arb_ctl_i 120 40
    # bank_req_i: latest bank_req_i[249] from u_deflate/u_lz_match/u_hash/_18951_
    set_port_budget bank_req_i 1090 70
    # cand_ctl_i: latest cand_ctl_i[32] from u_deflate/u_lz_match/gain102354
    set_port_budget cand_ctl_i 210 40
    # cand_o: earliest required cand_o[18] at u_deflate/u_lz_match/u_window/_27725_
    set_port_budget cand_o 830 0
    # evt_o: earliest required evt_o[1] at u_integrity/_1198_
    set_port_budget evt_o 260 10
    # inj_i: latest inj_i[0] from u_integrity/_1851_
    set_port_budget inj_i 110 40
    # lane_req_i: latest lane_req_i[90] from u_deflate/u_lz_match/gain36634
    set_port_budget lane_req_i 560 60
    # ram_ctl_i: latest ram_ctl_i[134] from u_deflate/u_lz_match/_05547_
    set_port_budget ram_ctl_i 120 40
  }
  abz_lz_window {
    # adv_i: latest adv_i from u_deflate/u_lz_match/gain45060
    set_port_budget adv_i 630 120
    # cand_i: latest cand_i[107] from u_deflate/u_lz_match/u_table/_226485_
    set_port_budget cand_i 150 40
    # cmp_ctl_i: latest cmp_ctl_i[101] from u_deflate/u_lz_match/_05929_
    set_port_budget cmp_ctl_i 130 40
    # cmp_cut_i: latest cmp_cut_i from u_deflate/u_lz_match/u_select/_5313_
    set_port_budget cmp_cut_i 410 70
    # cont_i: latest cont_i[32] from u_deflate/u_lz_match/u_select/_4761_
    set_port_budget cont_i 1290 50
    # cont_o: earliest required cont_o at u_deflate/u_lz_match/u_select/_3361_
    set_port_budget cont_o 1720 50
    # ecc_err_o: earliest required ecc_err_o at u_deflate/u_lz_match/u_select/_3925_
    set_port_budget ecc_err_o 1590 50
    # evt_o: earliest required evt_o[1] at u_integrity/_1140_
    set_port_budget evt_o 270 10
    # inj_i: latest inj_i[1] from u_integrity/_1850_
    set_port_budget inj_i 110 40
    # len_o: earliest required len_o[39] at u_deflate/u_lz_match/u_select/_3360_
    set_port_budget len_o 1770 0
    # wrd_ctl_i: latest wrd_ctl_i[19] from u_deflate/u_lz_match/gain107606
    set_port_budget wrd_ctl_i 230 40
  }
  abz_tok_hist {
    # cnt_bank_i: latest cnt_bank_i from u_deflate/u_tok_buf/_3120_
    set_port_budget cnt_bank_i 140 50
    # cnt_bytes_i: latest cnt_bytes_i[3] from u_deflate/gain101955
    set_port_budget cnt_bytes_i 180 60
    # cnt_lit_i: latest cnt_lit_i[0] from u_deflate/u_tok_buf/_6504_
    set_port_budget cnt_lit_i 360 60
    # cnt_match_i: latest cnt_match_i[0] from u_deflate/u_lz_match/u_outq.u_grp_fifo/_5434_
    set_port_budget cnt_match_i 140 50
    # cnt_starts_i: latest cnt_starts_i[73] from u_deflate/u_tok_buf/gain53991
    set_port_budget cnt_starts_i 500 50
    # cnt_valid_i: latest cnt_valid_i from u_deflate/u_tok_buf/_5151_
    set_port_budget cnt_valid_i 710 130
    # hist_rd_dist_cnt_o: earliest required hist_rd_dist_cnt_o[14] at
    # u_deflate/u_huff_tree/dist_cnt_q[14]$_DFF_P_
    set_port_budget hist_rd_dist_cnt_o 30 -10
    # hist_rd_dist_sym_i: latest hist_rd_dist_sym_i[0] from u_deflate/u_huff_tree/_06669_
    set_port_budget hist_rd_dist_sym_i 260 50
    # hist_rd_en_i: latest hist_rd_en_i from u_deflate/gain69654
    set_port_budget hist_rd_en_i 280 110
    # hist_rd_ll_cnt_o: earliest required hist_rd_ll_cnt_o[11] at
    # u_deflate/u_huff_tree/ll_cnt_q[11]$_DFF_P_
    set_port_budget hist_rd_ll_cnt_o 30 -10
    # hist_rd_ll_sym_i: latest hist_rd_ll_sym_i[4] from u_deflate/u_huff_tree/_05265_
    set_port_budget hist_rd_ll_sym_i 180 50
    # hist_release_i: latest hist_release_i from u_deflate/u_tok_buf/gain69626
    set_port_budget hist_release_i 310 60
    # init_done_o: earliest required init_done_o at u_deflate/u_tok_buf/_3448_
    set_port_budget init_done_o 820 60
    # rd_bank_i: latest rd_bank_i from u_deflate/u_tok_buf/_3574_
    set_port_budget rd_bank_i 140 50
  }
  abz_inf_src {
    # avail_o: earliest required avail_o[0] at u_inflate/u_dec/_17586_
    set_port_budget avail_o 520 50
    # bytes_o: earliest required bytes_o[52] at u_inflate/u_dec/_13658_
    set_port_budget bytes_o 940 90
    # err_o: earliest required err_o[7] at u_inflate/u_dec/_18795_
    set_port_budget err_o 430 10
    # exhausted_o: earliest required exhausted_o at u_inflate/u_dec/_12832_
    set_port_budget exhausted_o 1100 60
    # src_i: latest src_i[179] from u_verify/_08917_
    set_port_budget src_i 480 60
    # src_ready_o: earliest required src_ready_o at u_verify/_14462_
    set_port_budget src_ready_o 820 10
    # src_valid_i: latest src_valid_i from u_verify/_14458_
    set_port_budget src_valid_i 280 60
    # start_i: latest start_i from u_inflate/u_dec/gain52042
    set_port_budget start_i 470 120
    # take_i: latest take_i from u_inflate/u_dec/_23143_
    set_port_budget take_i 440 110
    # total_o: earliest required total_o[1] at u_inflate/u_dec/_21173_
    set_port_budget total_o 180 30
  }
  abz_inf_frame {
    # abort_i: latest abort_i from u_inflate/u_dec/_22974_
    set_port_budget abort_i 1020 100
    # bits_i: latest bits_i[14] from u_inflate/u_dec/gain88192
    set_port_budget bits_i 330 50
    # consume_o: earliest required consume_o[3] at u_inflate/u_dec/_13504_
    set_port_budget consume_o 660 30
    # done_o: earliest required done_o at u_inflate/u_dec/_13347_
    set_port_budget done_o 500 40
    # err_o: earliest required err_o[2] at u_inflate/u_dec/_12830_
    set_port_budget err_o 610 30
    # framing_i: latest framing_i[0] from u_inflate/u_dec/gain46570
    set_port_budget framing_i 480 70
    # nbits_i: latest nbits_i[4] from u_inflate/u_dec/gain60170
    set_port_budget nbits_i 440 90
    # start_i: latest start_i from u_inflate/u_dec/gain52042
    set_port_budget start_i 470 120
    # wait_o: earliest required wait_o at u_inflate/u_dec/_13395_
    set_port_budget wait_o 370 30
    # busy_o meets only engine ports or constants, so the default budget stays
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # bits_i to done_o 584 of 2170 ps, bits_i to err_o 540 of 2060 ps, nbits_i to consume_o 499 of
    # 1900 ps, nbits_i to err_o 263 of 1950 ps, nbits_i to wait_o 403 of 2190 ps
  }
  abz_inf_hdr {
    # abort_i: latest abort_i from u_inflate/u_dec/_22976_
    set_port_budget abort_i 1280 60
    # bits_i: latest bits_i[14] from u_inflate/u_dec/gain88192
    set_port_budget bits_i 330 40
    # clear_o: earliest required clear_o at u_inflate/u_dec/gain29770
    set_port_budget clear_o 380 20
    # consume_o: earliest required consume_o[2] at u_inflate/u_dec/_14007_
    set_port_budget consume_o 810 30
    # d_cnt_o: earliest required d_cnt_o[38] at u_inflate/u_dec/u_dtab/_19275_
    set_port_budget d_cnt_o 770 40
    # d_len_o: earliest required d_len_o[20] at u_inflate/u_dec/u_dtab/_18690_
    set_port_budget d_len_o 770 110
    # done_o: earliest required done_o at u_inflate/u_dec/_12849_
    set_port_budget done_o 510 30
    # err_o: earliest required err_o[1] at u_inflate/u_dec/_12846_
    set_port_budget err_o 610 30
    # exhausted_i: latest exhausted_i from u_inflate/u_dec/u_src/_6876_
    set_port_budget exhausted_i 350 60
    # fixed_i: latest fixed_i from u_inflate/u_dec/_12042_
    set_port_budget fixed_i 450 50
    # ll_cnt_o: earliest required ll_cnt_o[29] at u_inflate/u_dec/u_tab/_108494_
    set_port_budget ll_cnt_o 1890 30
    # ll_known_o: earliest required ll_known_o at u_inflate/u_dec/_20046_
    set_port_budget ll_known_o 2090 20
    # ll_len_o: earliest required ll_len_o[1024] at u_inflate/u_dec/_12855_
    set_port_budget ll_len_o 610 40
    # nbits_i: latest nbits_i[4] from u_inflate/u_dec/gain60170
    set_port_budget nbits_i 440 70
    # nlen_o: earliest required nlen_o[8] at u_inflate/u_dec/_23138_
    set_port_budget nlen_o 130 10
    # stall_o: earliest required stall_o at u_inflate/u_dec/_22975_
    set_port_budget stall_o 330 40
    # start_i: latest start_i from u_inflate/u_dec/_23141_
    set_port_budget start_i 450 80
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # bits_i to err_o 175 of 2060 ps, nbits_i to clear_o 274 of 2180 ps, nbits_i to consume_o 501 of
    # 1750 ps, nbits_i to err_o 283 of 1950 ps, nbits_i to stall_o 626 of 2230 ps
  }
  abz_inf_tab {
    # counts_i: latest counts_i[98] from u_inflate/u_dec/u_hdr/u_lens/_52389_
    set_port_budget counts_i 150 40
    # done_o: earliest required done_o at u_inflate/u_dec/_12851_
    set_port_budget done_o 560 40
    # err_o: earliest required err_o[0] at u_inflate/u_dec/_12852_
    set_port_budget err_o 650 30
    # lens_i: latest lens_i[1151] from u_inflate/u_dec/u_hdr/u_lens/_54936_
    set_port_budget lens_i 150 40
    # nsyms_i: latest nsyms_i[8] from u_inflate/u_dec/_23139_
    set_port_budget nsyms_i 250 60
    # par_inj_i: latest par_inj_i from _1812_
    set_port_budget par_inj_i 130 50
    # rd_addr_i: latest rd_addr_i[9] from u_inflate/u_dec/gain274
    set_port_budget rd_addr_i 2200 60
    # rd_en_i: latest rd_en_i from u_inflate/u_dec/_23137_
    set_port_budget rd_en_i 300 80
    # rd_entry_o: earliest required rd_entry_o[13] at u_inflate/u_dec/_12933_
    set_port_budget rd_entry_o 1160 20
    # rd_par_err_o: earliest required rd_par_err_o at u_inflate/u_dec/_13440_
    set_port_budget rd_par_err_o 640 30
    # start_i: latest start_i from u_inflate/u_dec/_20048_
    set_port_budget start_i 510 60
  }
  abz_inf_dtab {
    # counts_i: latest counts_i[4] from u_inflate/u_dec/u_hdr/u_lens/_33832_
    set_port_budget counts_i 140 40
    # done_o: earliest required done_o at u_inflate/u_dec/_12851_
    set_port_budget done_o 560 80
    # err_o: earliest required err_o[1] at u_inflate/u_dec/_12857_
    set_port_budget err_o 690 30
    # len_o: earliest required len_o[44] at u_inflate/u_dec/_20284_
    set_port_budget len_o 550 40
    # lens_i: latest lens_i[124] from u_inflate/u_dec/u_hdr/u_lens/_54925_
    set_port_budget lens_i 150 40
    # ok_o: earliest required ok_o[9] at u_inflate/u_dec/_13283_
    set_port_budget ok_o 740 70
    # rank_o: earliest required rank_o[85] at u_inflate/u_dec/gain20267
    set_port_budget rank_o 1480 40
    # start_i: latest start_i from u_inflate/u_dec/_23140_
    set_port_budget start_i 1290 50
    # step_o: earliest required step_o[126] at u_inflate/u_dec/_13196_
    set_port_budget step_o 980 70
    # value_bits_i: latest value_bits_i[10] from u_inflate/u_dec/_18437_
    set_port_budget value_bits_i 550 70
    # value_o: earliest required value_o[0] at u_inflate/u_dec/_20980_
    set_port_budget value_o 160 30
    # value_rank_i: latest value_rank_i[4] from u_inflate/u_dec/_11649_
    set_port_budget value_rank_i 110 40
    # window_i: latest window_i[14] from u_inflate/u_dec/gain88192
    set_port_budget window_i 330 50
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # value_rank_i to value_o 724 of 2730 ps, window_i to len_o 590 of 2120 ps, window_i to ok_o
    # 1122 of 1930 ps, window_i to rank_o 621 of 1190 ps, window_i to step_o 1123 of 1690 ps
  }
}

# Static test mode and asynchronous reset at the top
if {[llength [get_ports -quiet test_mode_i]] > 0} {
  # Hold test_mode_i low, because it changes only in scan test with the clock stopped.
  # This also turns off the scan path from rst_ni around the reset synchronizer.
  set_case_analysis 0 [get_ports test_mode_i]

  # Cut paths from rst_ni, because it reaches only the asynchronous clear of the reset
  # synchronizer, whose release is retimed by two flops before any other flop sees it.
  set_false_path -from [get_ports rst_ni]
}
