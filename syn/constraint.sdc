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
# abz_cksum: make pnr-latency LATENCY_STAGE=6_final at c89a145
dict set insertion_delay abz_cksum {107 63}
# abz_cmd_cpl: make pnr-latency at 84cc615
dict set insertion_delay abz_cmd_cpl {356 246}
# abz_cmd_fetch: provisional, make pnr-latency LATENCY_STAGE=6_final on its layout at fbad627
dict set insertion_delay abz_cmd_fetch {233 141}
# abz_cmd_queue: make pnr-latency LATENCY_STAGE=6_final at ef8e3c7
dict set insertion_delay abz_cmd_queue {126 66}
# abz_enc_ctrl: make pnr-latency LATENCY_STAGE=6_final at 3bdebdf
dict set insertion_delay abz_enc_ctrl {180 102}
# abz_enc_pack: make pnr-latency LATENCY_STAGE=6_final at a935023
dict set insertion_delay abz_enc_pack {224 131}
# abz_huff_hdr: make pnr-latency LATENCY_STAGE=6_final at a935023
dict set insertion_delay abz_huff_hdr {129 72}
# abz_huff_pass: make pnr-latency LATENCY_STAGE=6_final at a935023
dict set insertion_delay abz_huff_pass {187 112}
# abz_inf_dtab: make pnr-latency at 2b4c847
dict set insertion_delay abz_inf_dtab {160 104}
# abz_inf_frame: make pnr-latency LATENCY_STAGE=6_final at ef8e3c7
dict set insertion_delay abz_inf_frame {118 54}
# abz_inf_save: make pnr-latency LATENCY_STAGE=6_final at ca5d940
dict set insertion_delay abz_inf_save {164 93}
# abz_inf_src: make pnr-latency LATENCY_STAGE=6_final at 3bdebdf
dict set insertion_delay abz_inf_src {118 66}
# abz_integrity: make pnr-latency LATENCY_STAGE=6_final at e28ca89
dict set insertion_delay abz_integrity {116 60}
# abz_lz_hash: make pnr-latency LATENCY_STAGE=6_final at aa55175
dict set insertion_delay abz_lz_hash {113 69}
# abz_lz_outq: make pnr-latency LATENCY_STAGE=6_final at a935023
dict set insertion_delay abz_lz_outq {188 108}
# abz_lz_save_sum: make pnr-latency LATENCY_STAGE=6_final at ca5d940
dict set insertion_delay abz_lz_save_sum {125 69}
# abz_lz_select: make pnr-latency LATENCY_STAGE=6_final at 84bf2c4
dict set insertion_delay abz_lz_select {137 70}
# abz_lz_table at TableRows 128 TableBanks 4: make pnr-latency at 7dde25e
dict set insertion_delay {abz_lz_table TableRows 128 TableBanks 4} {293 194}
# abz_lz_unpack: make pnr-latency LATENCY_STAGE=6_final at de4bd4c
dict set insertion_delay abz_lz_unpack {135 76}
# abz_lz_window_lane: make pnr-latency at 27e96e0
dict set insertion_delay abz_lz_window_lane {510 372}
# abz_ram_1r1w at Width 19 Depth 512: make pnr-latency LATENCY_STAGE=6_final at 3bdebdf
dict set insertion_delay {abz_ram_1r1w Width 19 Depth 512} {115 71}
# abz_ram_1r1w at Width 64 Depth 128: make pnr-latency LATENCY_STAGE=6_final at 1a97820
dict set insertion_delay {abz_ram_1r1w Width 64 Depth 128} {93 49}
# abz_rr_arb at N 8: make pnr-latency LATENCY_STAGE=6_final at af45930
dict set insertion_delay {abz_rr_arb N 8} {49 24}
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
# netlist of the whole-engine run at f335484 (make synth-budgets). An input delay is the latest
# arrival at WC and the earliest at BC where the group is driven outside the block. An output
# delay leaves the earliest setup required time at WC and the latest hold required time of either
# corner. Each is rounded to 10 ps against the block. A port not named keeps the default budget.
# The sections are copied as make synth-budgets prints them in budgets.log, with their
# combinational paths timed by syn/budget_ports.tcl. A module used more than once takes the
# figures of the instance that BUDGET_BLOCKS in syn/Makefile.synth names for it. The blocks of
# the stream RTL take their sections from the engine run of that RTL at d8ce89f instead, with
# each block's instance given to make synth-budgets in BUDGET_BLOCKS (abz_lz_save_sum at
# u_deflate/u_lz_match/u_save/u_sum, abz_inf_save at u_inflate/u_copy/u_save, abz_lz_save at
# u_deflate/u_lz_match/u_save, abz_cmd_load at u_cmd.u_load). The context client abz_dma_wr_ctx
# has no section, because that run flattened it into abz_dma_wr.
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
    # beat_o: earliest required beat_o[9] at u_verify/gain119851
    set_port_budget beat_o 1260 20
    # beat_ready_i: latest beat_ready_i from u_verify/_09357_
    set_port_budget beat_ready_i 1040 70
    # beat_valid_o: earliest required beat_valid_o at u_verify/_09356_
    set_port_budget beat_valid_o 890 50
    # done_count_o: earliest required done_count_o[2] at u_deflate/u_enc/_19741_
    set_port_budget done_count_o 1280 40
    # done_o: earliest required done_o[137] at u_verify/gain65206
    set_port_budget done_o 880 30
    # done_ready_i: latest done_ready_i from u_verify/_09351_
    set_port_budget done_ready_i 830 70
    # done_valid_o: earliest required done_valid_o at u_verify/_04526_
    set_port_budget done_valid_o 690 30
    # flush_i: latest flush_i[73] from u_deflate/u_enc/_12830_
    set_port_budget flush_i 410 70
    # flush_ready_o: earliest required flush_ready_o at u_deflate/u_enc/gain70041
    set_port_budget flush_ready_o 240 -10
    # in_i: latest in_i[272] from u_deflate/u_enc/gain129940
    set_port_budget in_i 140 40
    # in_valid_i: latest in_valid_i from u_deflate/u_enc/u_pipe/_66222_
    set_port_budget in_valid_i 120 40
    # out_count_o: earliest required out_count_o[0] at u_deflate/u_enc/_19756_
    set_port_budget out_count_o 1420 50
    # flush_valid_i meets only engine ports or constants, so the default budget stays
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # in_i to flush_ready_o 322 of 2620 ps, in_valid_i to flush_ready_o 266 of 2640 ps
  }
  abz_enc_ctrl {
    # bank_info_i: latest bank_info_i[204] from u_deflate/u_enc/gain130152
    set_port_budget bank_info_i 130 40
    # cb_full_i: latest cb_full_i[0] from u_deflate/u_enc/_12551_
    set_port_budget cb_full_i 160 50
    # dict_i: latest dict_i[32] from u_deflate/_15937_
    set_port_budget dict_i 440 70
    # dict_ready_o: earliest required dict_ready_o at u_deflate/_07935_
    set_port_budget dict_ready_o 190 10
    # dict_valid_i: latest dict_valid_i from u_deflate/_07934_
    set_port_budget dict_valid_i 220 60
    # eob_code_i: latest eob_code_i[33] from u_deflate/u_enc/_10311_
    set_port_budget eob_code_i 120 40
    # flush_o: earliest required flush_o[106] at u_deflate/u_enc/_19441_
    set_port_budget flush_o 90 10
    # flush_push_o: earliest required flush_push_o at u_deflate/u_enc/_12554_
    set_port_budget flush_push_o 370 20
    # flush_room_i: latest flush_room_i from u_deflate/u_enc/_19749_
    set_port_budget flush_room_i 290 60
    # hdr_rd_addr_o: earliest required hdr_rd_addr_o[2] at u_deflate/u_enc/gain120156
    set_port_budget hdr_rd_addr_o 100 -40
    # hdr_rd_en_o: earliest required hdr_rd_en_o at u_deflate/u_enc/gain13132
    set_port_budget hdr_rd_en_o 140 -40
    # issue_o: earliest required issue_o at u_deflate/u_enc/gain11283
    set_port_budget issue_o 270 0
    # issue_ok_i: latest issue_ok_i from u_deflate/u_enc/_19772_
    set_port_budget issue_ok_i 430 60
    # item_o: earliest required item_o[59] at u_deflate/u_enc/u_pipe/_37433_
    set_port_budget item_o 690 0
    # item_valid_o: earliest required item_valid_o at u_deflate/u_enc/u_pipe/_33118_
    set_port_budget item_valid_o 340 -20
    # match_free_ptr_o: earliest required match_free_ptr_o[0] at
    # u_deflate/u_tok_buf/match_free_q[0]$_DFF_PN0_
    set_port_budget match_free_ptr_o 50 -20
    # match_rd_addr_o: earliest required match_rd_addr_o[9] at
    # u_deflate/u_tok_buf/u_match_ring.u_ram/_38037_
    set_port_budget match_rd_addr_o 380 -10
    # match_rd_data_i: latest match_rd_data_i[103] from
    # u_deflate/u_tok_buf/u_match_ring.u_dec/_1167_
    set_port_budget match_rd_data_i 1230 80
    # match_rd_en_o: earliest required match_rd_en_o at
    # u_deflate/u_tok_buf/u_match_ring.u_ram/_38032_
    set_port_budget match_rd_en_o 330 -20
    # match_rd_uncorr_i: latest match_rd_uncorr_i from u_deflate/u_tok_buf/_6783_
    set_port_budget match_rd_uncorr_i 1180 50
    # raw_free_ptr_o: earliest required raw_free_ptr_o[10] at
    # u_deflate/u_tok_buf/raw_free_q[10]$_DFF_PN0_
    set_port_budget raw_free_ptr_o 50 -20
    # raw_rd_addr_o: earliest required raw_rd_addr_o[8] at
    # u_deflate/u_tok_buf/u_raw_ring.u_ram/_31411_
    set_port_budget raw_rd_addr_o 340 -20
    # raw_rd_en_o: earliest required raw_rd_en_o at u_deflate/u_tok_buf/u_raw_ring.u_ram/_31404_
    set_port_budget raw_rd_en_o 290 -20
    # release_bank_o: earliest required release_bank_o at u_deflate/u_enc/gain78094
    set_port_budget release_bank_o 170 -10
    # release_valid_o: earliest required release_valid_o at u_deflate/u_enc/gain86044
    set_port_budget release_valid_o 270 0
    # sum_i: latest sum_i[93] from u_deflate/_10282_
    set_port_budget sum_i 490 80
    # sum_ready_o: earliest required sum_ready_o at u_deflate/_08194_
    set_port_budget sum_ready_o 190 10
    # sum_valid_i: latest sum_valid_i from u_deflate/_08193_
    set_port_budget sum_valid_i 200 60
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # dict_valid_i to dict_ready_o 85 of 2590 ps, dict_valid_i to flush_push_o 110 of 2410 ps,
    # dict_valid_i to hdr_rd_en_o 358 of 2640 ps, dict_valid_i to issue_o 422 of 2510 ps,
    # dict_valid_i to sum_ready_o 110 of 2590 ps, flush_room_i to dict_ready_o 87 of 2520 ps,
    # flush_room_i to flush_push_o 113 of 2340 ps, flush_room_i to hdr_rd_en_o 361 of 2570 ps,
    # flush_room_i to issue_o 424 of 2440 ps, flush_room_i to sum_ready_o 113 of 2520 ps, issue_ok_i
    # to dict_ready_o 83 of 2380 ps, issue_ok_i to flush_push_o 109 of 2200 ps, issue_ok_i to
    # hdr_rd_en_o 357 of 2430 ps, issue_ok_i to issue_o 420 of 2300 ps, issue_ok_i to raw_rd_en_o
    # 336 of 2280 ps, issue_ok_i to sum_ready_o 109 of 2380 ps, sum_i to flush_o 22 of 2420 ps,
    # sum_valid_i to dict_ready_o 86 of 2610 ps, sum_valid_i to flush_push_o 112 of 2430 ps,
    # sum_valid_i to hdr_rd_en_o 360 of 2660 ps, sum_valid_i to issue_o 423 of 2530 ps, sum_valid_i
    # to sum_ready_o 112 of 2610 ps
  }
  abz_enc_pipe {
    # dist_i: latest dist_i[1139] from u_deflate/u_enc/_10134_
    set_port_budget dist_i 120 40
    # hdr_rd_data_i: latest hdr_rd_data_i[62] from u_deflate/u_enc/g_hdr[0].u_hdr_words/_158_
    set_port_budget hdr_rd_data_i 250 60
    # item_i: latest item_i[187] from u_deflate/u_enc/u_ctrl/_7217_
    set_port_budget item_i 170 40
    # item_valid_i: latest item_valid_i from u_deflate/u_enc/u_ctrl/_3634_
    set_port_budget item_valid_i 120 40
    # lane_rd_addr_o: earliest required lane_rd_addr_o[70] at u_deflate/u_enc/gain129770
    set_port_budget lane_rd_addr_o 190 -30
    # lane_rd_data_i: latest lane_rd_data_i[75] from u_deflate/u_enc/g_lane[3].u_lit_table/_392_
    set_port_budget lane_rd_data_i 340 60
    # lane_rd_en_o: earliest required lane_rd_en_o[7] at u_deflate/u_enc/g_lane[7].u_lit_table/_378_
    set_port_budget lane_rd_en_o 170 -20
    # ll_hi_i: latest ll_hi_i[360] from u_deflate/u_enc/_10336_
    set_port_budget ll_hi_i 120 40
    # pack_o: earliest required pack_o[270] at u_deflate/u_enc/u_pack/_09528_
    set_port_budget pack_o 1120 10
    # pack_valid_o: earliest required pack_valid_o at u_deflate/u_enc/u_pack/_09532_
    set_port_budget pack_valid_o 690 10
    # raw_rd_data_i: latest raw_rd_data_i[104] from u_deflate/u_tok_buf/u_raw_ring.u_dec/_1761_
    set_port_budget raw_rd_data_i 1120 90
    # raw_rd_uncorr_i: latest raw_rd_uncorr_i from u_deflate/u_tok_buf/_6803_
    set_port_budget raw_rd_uncorr_i 1110 60
  }
  abz_inf_copy {
    # chunk_o: earliest required chunk_o[114] at u_inflate/_05816_
    set_port_budget chunk_o 760 0
    # chunk_ready_i: latest chunk_ready_i from u_inflate/_11254_
    set_port_budget chunk_ready_i 510 60
    # chunk_valid_o: earliest required chunk_valid_o at u_inflate/_07142_
    set_port_budget chunk_valid_o 470 50
    # dict_i: latest dict_i[12] from gain123229
    set_port_budget dict_i 140 40
    # dict_ready_o: earliest required dict_ready_o at u_dma_rd/g_dsrc.u_ddict/_6309_
    set_port_budget dict_ready_o 720 10
    # dict_valid_i: latest dict_valid_i from u_dma_rd/g_dsrc.u_ddict/_7281_
    set_port_budget dict_valid_i 200 60
    # hist_ecc_evt_o: earliest required hist_ecc_evt_o[0] at u_integrity/_1710_
    set_port_budget hist_ecc_evt_o 250 0
    # hist_ecc_inj_i: latest hist_ecc_inj_i[0] from u_integrity/_1857_
    set_port_budget hist_ecc_inj_i 110 40
    # tok_i: latest tok_i[46] from u_inflate/u_dec/u_tok_fifo/_4339_
    set_port_budget tok_i 440 60
    # tok_ready_o: earliest required tok_ready_o at u_inflate/u_dec/u_tok_fifo/_4894_
    set_port_budget tok_ready_o 250 30
    # tok_valid_i: latest tok_valid_i from u_inflate/u_dec/u_tok_fifo/_7088_
    set_port_budget tok_valid_i 220 80
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # dict_i to dict_ready_o 260 of 2140 ps, dict_valid_i to dict_ready_o 30 of 2080 ps, tok_i to
    # dict_ready_o 178 of 1840 ps, tok_i to tok_ready_o 523 of 2310 ps, tok_valid_i to dict_ready_o
    # 68 of 2060 ps
  }
  abz_inf_src {
    # avail_o: earliest required avail_o[0] at u_inflate/u_dec/_13156_
    set_port_budget avail_o 500 60
    # bytes_o: earliest required bytes_o[63] at u_inflate/u_dec/_09379_
    set_port_budget bytes_o 930 90
    # err_o: earliest required err_o[7] at u_inflate/u_dec/_14032_
    set_port_budget err_o 370 0
    # exhausted_o: earliest required exhausted_o at u_inflate/u_dec/_08475_
    set_port_budget exhausted_o 980 40
    # src_i: latest src_i[92] from u_verify/_04948_
    set_port_budget src_i 490 60
    # src_ready_o: earliest required src_ready_o at u_verify/_09376_
    set_port_budget src_ready_o 980 10
    # src_valid_i: latest src_valid_i from u_verify/_09372_
    set_port_budget src_valid_i 280 60
    # start_i: latest start_i from u_inflate/u_dec/gain13780
    set_port_budget start_i 1010 190
    # take_i: latest take_i from u_inflate/u_dec/_15705_
    set_port_budget take_i 310 80
    # total_o: earliest required total_o[4] at u_inflate/u_dec/_13441_
    set_port_budget total_o 200 40
  }
  abz_inf_frame {
    # abort_i: latest abort_i from u_inflate/u_dec/_15566_
    set_port_budget abort_i 940 110
    # bits_i: latest bits_i[14] from u_inflate/u_dec/gain96704
    set_port_budget bits_i 300 50
    # consume_o: earliest required consume_o[3] at u_inflate/u_dec/_09088_
    set_port_budget consume_o 730 40
    # dict_i: latest dict_i from u_inflate/u_dec/_07930_
    set_port_budget dict_i 110 40
    # dictid_o: earliest required dictid_o[0] at u_inflate/u_dec/_15072_
    set_port_budget dictid_o 220 20
    # done_o: earliest required done_o at u_inflate/u_dec/_08973_
    set_port_budget done_o 570 30
    # err_o: earliest required err_o[0] at u_inflate/u_dec/_08457_
    set_port_budget err_o 610 20
    # fdict_o: earliest required fdict_o at u_inflate/u_dec/_14726_
    set_port_budget fdict_o 130 20
    # framing_i: latest framing_i[0] from u_inflate/u_dec/gain51620
    set_port_budget framing_i 500 70
    # nbits_i: latest nbits_i[3] from u_inflate/u_dec/gain71922
    set_port_budget nbits_i 360 100
    # start_i: latest start_i from u_inflate/u_dec/gain13780
    set_port_budget start_i 1010 190
    # wait_o: earliest required wait_o at u_inflate/u_dec/_08963_
    set_port_budget wait_o 320 20
    # busy_o meets only engine ports or constants, so the default budget stays
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # bits_i to done_o 483 of 2130 ps, bits_i to err_o 464 of 2090 ps, nbits_i to consume_o 442 of
    # 1910 ps, nbits_i to done_o 494 of 2070 ps, nbits_i to err_o 281 of 2030 ps, nbits_i to wait_o
    # 353 of 2320 ps
  }
  abz_inf_hdr {
    # abort_i: latest abort_i from u_inflate/u_dec/_15568_
    set_port_budget abort_i 1280 70
    # bits_i: latest bits_i[14] from u_inflate/u_dec/gain96704
    set_port_budget bits_i 300 40
    # clear_o: earliest required clear_o at u_inflate/u_dec/gain38436
    set_port_budget clear_o 380 10
    # consume_o: earliest required consume_o[1] at u_inflate/u_dec/_08901_
    set_port_budget consume_o 890 40
    # d_cnt_o: earliest required d_cnt_o[62] at u_inflate/u_dec/u_dtab/_19016_
    set_port_budget d_cnt_o 810 50
    # d_len_o: earliest required d_len_o[41] at u_inflate/u_dec/u_dtab/_18548_
    set_port_budget d_len_o 830 100
    # done_o: earliest required done_o at u_inflate/u_dec/_08975_
    set_port_budget done_o 530 20
    # err_o: earliest required err_o[0] at u_inflate/u_dec/_08463_
    set_port_budget err_o 650 30
    # exhausted_i: latest exhausted_i from u_inflate/u_dec/u_src/_6942_
    set_port_budget exhausted_i 420 70
    # fixed_i: latest fixed_i from u_inflate/u_dec/_08108_
    set_port_budget fixed_i 350 60
    # ll_cnt_o: earliest required ll_cnt_o[82] at u_inflate/u_dec/u_tab/_109337_
    set_port_budget ll_cnt_o 1700 40
    # ll_known_o: earliest required ll_known_o at u_inflate/u_dec/_15201_
    set_port_budget ll_known_o 1910 50
    # ll_len_o: earliest required ll_len_o[1024] at u_inflate/u_dec/_08438_
    set_port_budget ll_len_o 560 40
    # nbits_i: latest nbits_i[5] from u_inflate/u_dec/gain71921
    set_port_budget nbits_i 380 120
    # nlen_o: earliest required nlen_o[2] at u_inflate/u_dec/_14007_
    set_port_budget nlen_o 130 10
    # stall_o: earliest required stall_o at u_inflate/u_dec/gain6987
    set_port_budget stall_o 330 20
    # start_i: latest start_i from u_inflate/u_dec/_15701_
    set_port_budget start_i 350 70
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # bits_i to err_o 194 of 2050 ps, nbits_i to clear_o 279 of 2240 ps, nbits_i to consume_o 513 of
    # 1730 ps, nbits_i to err_o 300 of 1970 ps, nbits_i to stall_o 618 of 2290 ps
  }
  abz_inf_cl {
    # bits_i: latest bits_i[47] from u_inflate/u_dec/u_hdr/_4829_
    set_port_budget bits_i 680 90
    # build_i: latest build_i from u_inflate/u_dec/u_hdr/_4201_
    set_port_budget build_i 110 40
    # count_o: earliest required count_o[8] at u_inflate/u_dec/u_hdr/pend_count_q[8]$_DFF_PN0_
    set_port_budget count_o 40 -20
    # end_o: earliest required end_o[23] at u_inflate/u_dec/u_hdr/pend_end_q[23]$_DFF_PN0_
    set_port_budget end_o 40 -20
    # err_o: earliest required err_o[2] at u_inflate/u_dec/u_hdr/_3017_
    set_port_budget err_o 1060 40
    # lens_i: latest lens_i[28] from u_inflate/u_dec/u_hdr/_2949_
    set_port_budget lens_i 130 40
    # sym_o: earliest required sym_o[4] at u_inflate/u_dec/u_hdr/pend_sym_q[4]$_DFF_PN0_
    set_port_budget sym_o 40 -20
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # bits_i to count_o 1818 of 2280 ps, bits_i to end_o 1795 of 2280 ps, bits_i to sym_o 1819 of
    # 2280 ps
  }
  abz_inf_lens {
    # clear_i: latest clear_i from u_inflate/u_dec/gain38436
    set_port_budget clear_i 660 120
    # d_cnt_o: earliest required d_cnt_o[62] at u_inflate/u_dec/u_dtab/_19016_
    set_port_budget d_cnt_o 810 50
    # d_len_o: earliest required d_len_o[41] at u_inflate/u_dec/u_dtab/_18548_
    set_port_budget d_len_o 830 100
    # fixed_i: latest fixed_i from u_inflate/u_dec/_08108_
    set_port_budget fixed_i 350 60
    # ll_cnt_o: earliest required ll_cnt_o[82] at u_inflate/u_dec/u_tab/_109337_
    set_port_budget ll_cnt_o 1700 40
    # ll_len_o: earliest required ll_len_o[1024] at u_inflate/u_dec/_08438_
    set_port_budget ll_len_o 560 40
    # nlen_i: latest nlen_i[8] from u_inflate/u_dec/u_hdr/_2923_
    set_port_budget nlen_i 220 50
    # wr_count_i: latest wr_count_i[3] from u_inflate/u_dec/u_hdr/_4114_
    set_port_budget wr_count_i 120 40
    # wr_start_i: latest wr_start_i[17] from u_inflate/u_dec/u_hdr/_4137_
    set_port_budget wr_start_i 120 40
    # wr_valid_i: latest wr_valid_i[2] from u_inflate/u_dec/u_hdr/_4154_
    set_port_budget wr_valid_i 110 40
    # wr_value_i: latest wr_value_i[6] from u_inflate/u_dec/u_hdr/_4084_
    set_port_budget wr_value_i 120 40
  }
  abz_inf_tab {
    # counts_i: latest counts_i[134] from u_inflate/u_dec/u_hdr/u_lens/_54787_
    set_port_budget counts_i 150 40
    # done_o: earliest required done_o at u_inflate/u_dec/_08435_
    set_port_budget done_o 550 40
    # err_o: earliest required err_o[3] at u_inflate/u_dec/_08437_
    set_port_budget err_o 540 20
    # lens_i: latest lens_i[1151] from u_inflate/u_dec/u_hdr/u_lens/_54936_
    set_port_budget lens_i 150 40
    # nsyms_i: latest nsyms_i[8] from u_inflate/u_dec/_15699_
    set_port_budget nsyms_i 280 60
    # par_inj_i: latest par_inj_i from _23_
    set_port_budget par_inj_i 130 50
    # rd_addr_i: latest rd_addr_i[3] from u_inflate/u_dec/gain118
    set_port_budget rd_addr_i 2210 60
    # rd_en_i: latest rd_en_i from u_inflate/u_dec/_15703_
    set_port_budget rd_en_i 320 80
    # rd_entry_o: earliest required rd_entry_o[12] at u_inflate/u_dec/_08502_
    set_port_budget rd_entry_o 1150 10
    # rd_par_err_o: earliest required rd_par_err_o at u_inflate/u_dec/_08895_
    set_port_budget rd_par_err_o 590 20
    # start_i: latest start_i from u_inflate/u_dec/_15204_
    set_port_budget start_i 430 60
  }
  abz_inf_dtab {
    # counts_i: latest counts_i[3] from u_inflate/u_dec/u_hdr/u_lens/_33833_
    set_port_budget counts_i 140 40
    # done_o: earliest required done_o at u_inflate/u_dec/_08435_
    set_port_budget done_o 540 90
    # err_o: earliest required err_o[1] at u_inflate/u_dec/_08440_
    set_port_budget err_o 600 20
    # len_o: earliest required len_o[48] at u_inflate/u_dec/_15396_
    set_port_budget len_o 490 50
    # lens_i: latest lens_i[126] from u_inflate/u_dec/u_hdr/u_lens/_54927_
    set_port_budget lens_i 150 40
    # ok_o: earliest required ok_o[19] at u_inflate/u_dec/_08829_
    set_port_budget ok_o 650 100
    # rank_o: earliest required rank_o[71] at u_inflate/u_dec/gain20709
    set_port_budget rank_o 1380 40
    # start_i: latest start_i from u_inflate/u_dec/_15700_
    set_port_budget start_i 1320 50
    # step_o: earliest required step_o[16] at u_inflate/u_dec/_08637_
    set_port_budget step_o 1000 60
    # value_bits_i: latest value_bits_i[3] from u_inflate/u_dec/_13852_
    set_port_budget value_bits_i 550 70
    # value_o: earliest required value_o[4] at u_inflate/u_dec/_13370_
    set_port_budget value_o 160 40
    # value_rank_i: latest value_rank_i[1] from u_inflate/u_dec/_07932_
    set_port_budget value_rank_i 120 40
    # window_i: latest window_i[19] from u_inflate/u_dec/gain107502
    set_port_budget window_i 270 50
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # value_rank_i to value_o 735 of 2720 ps, window_i to len_o 572 of 2240 ps, window_i to ok_o
    # 1208 of 2080 ps, window_i to rank_o 712 of 1350 ps, window_i to step_o 1187 of 1730 ps
  }
  abz_lz_unpack {
    # dict_sum_o: earliest required dict_sum_o[28] at u_deflate/gain41273
    set_port_budget dict_sum_o 190 10
    # dict_sum_used_o: earliest required dict_sum_used_o at u_deflate/_15940_
    set_port_budget dict_sum_used_o 150 10
    # dict_sum_valid_o: earliest required dict_sum_valid_o at u_deflate/_07932_
    set_port_budget dict_sum_valid_o 420 10
    # grp_o: earliest required grp_o[23] at u_deflate/u_lz_match/gain74929
    set_port_budget grp_o 430 10
    # grp_ready_i: latest grp_ready_i from u_deflate/u_lz_match/gain55272
    set_port_budget grp_ready_i 700 130
    # grp_valid_o: earliest required grp_valid_o at u_deflate/u_lz_match/gain91311
    set_port_budget grp_valid_o 1070 30
    # job_i: latest job_i[117] from u_verify/_09935_
    set_port_budget job_i 210 60
    # job_ready_o: earliest required job_ready_o at u_deflate/_07961_
    set_port_budget job_ready_o 490 20
    # job_valid_i: latest job_valid_i from u_deflate/_15972_
    set_port_budget job_valid_i 410 70
    # src_i: latest src_i[8] from gain121803
    set_port_budget src_i 140 40
    # src_ready_o: earliest required src_ready_o at u_dma_rd/u_csrc.u_data/_4224_
    set_port_budget src_ready_o 820 30
    # src_valid_i: latest src_valid_i from u_dma_rd/u_csrc.u_data/_4257_
    set_port_budget src_valid_i 190 50
  }
  abz_lz_hash {
    # adv_i: latest adv_i from u_deflate/u_lz_match/gain55275
    set_port_budget adv_i 580 130
    # bank_req_o: earliest required bank_req_o[151] at u_deflate/u_lz_match/u_table/_127009_
    set_port_budget bank_req_o 300 -20
    # hash_ctl_i: latest hash_ctl_i[111] from u_deflate/u_lz_match/_06818_
    set_port_budget hash_ctl_i 130 40
    # lane_req_o: earliest required lane_req_o[38] at u_deflate/u_lz_match/gain59768
    set_port_budget lane_req_o 660 0
    # next_ctl_i: latest next_ctl_i[60] from u_deflate/u_lz_match/_06894_
    set_port_budget next_ctl_i 130 40
  }
  abz_lz_table {
    # adv_i: latest adv_i from u_deflate/u_lz_match/gain55275
    set_port_budget adv_i 580 130
    # arb_ctl_i: latest arb_ctl_i[132] from u_deflate/u_lz_match/_05787_
    set_port_budget arb_ctl_i 120 40
    # bank_req_i: latest bank_req_i[29] from u_deflate/u_lz_match/u_hash/_21226_
    set_port_budget bank_req_i 1100 60
    # cand_ctl_i: latest cand_ctl_i[31] from u_deflate/u_lz_match/gain112259
    set_port_budget cand_ctl_i 210 40
    # cand_o: earliest required cand_o[110] at u_deflate/u_lz_match/u_window/_3316_
    set_port_budget cand_o 790 0
    # evt_o: earliest required evt_o[1] at u_integrity/_1198_
    set_port_budget evt_o 260 10
    # inj_i: latest inj_i[1] from u_integrity/_1852_
    set_port_budget inj_i 110 40
    # lane_req_i: latest lane_req_i[90] from u_deflate/u_lz_match/u_hash/_18027_
    set_port_budget lane_req_i 550 50
    # ram_ctl_i: latest ram_ctl_i[139] from u_deflate/u_lz_match/_05778_
    set_port_budget ram_ctl_i 120 40
  }
  abz_lz_window {
    # adv_i: latest adv_i from u_deflate/u_lz_match/gain55272
    set_port_budget adv_i 700 130
    # cand_i: latest cand_i[107] from u_deflate/u_lz_match/u_table/_226549_
    set_port_budget cand_i 160 40
    # cmp_ctl_i: latest cmp_ctl_i[94] from u_deflate/u_lz_match/gain118494
    set_port_budget cmp_ctl_i 220 40
    # cmp_cut_i: latest cmp_cut_i from u_deflate/u_lz_match/u_select/_5486_
    set_port_budget cmp_cut_i 450 100
    # cont_i: latest cont_i[38] from u_deflate/u_lz_match/u_select/_4958_
    set_port_budget cont_i 1260 50
    # cont_o: earliest required cont_o at u_deflate/u_lz_match/u_select/_3413_
    set_port_budget cont_o 1750 50
    # ecc_err_o: earliest required ecc_err_o at u_deflate/u_lz_match/u_select/_3435_
    set_port_budget ecc_err_o 1640 50
    # evt_o: earliest required evt_o[1] at u_integrity/_1140_
    set_port_budget evt_o 270 10
    # inj_i: latest inj_i[1] from u_integrity/_1850_
    set_port_budget inj_i 110 40
    # len_o: earliest required len_o[40] at u_deflate/u_lz_match/u_select/_3420_
    set_port_budget len_o 1760 0
    # wrd_ctl_i: latest wrd_ctl_i[114] from u_deflate/u_lz_match/gain113203
    set_port_budget wrd_ctl_i 320 40
  }
  abz_lz_window_lane {
    # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain55270
    set_port_budget adv_i 740 150
    # compare_group_i: latest compare_group_i[39] from u_deflate/u_lz_match/gain118494
    set_port_budget compare_group_i 220 40
    # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5590_
    set_port_budget corrected_o 170 40
    # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain110630
    set_port_budget inject_i 240 50
    # limit_i: latest limit_i[2] from u_deflate/u_lz_match/u_window/_3894_
    set_port_budget limit_i 930 50
    # read_addr_i: latest read_addr_i[13] from u_deflate/u_lz_match/u_window/_3797_
    set_port_budget read_addr_i 1480 50
    # read_distance_i: latest read_distance_i[4] from u_deflate/u_lz_match/u_window/_4759_
    set_port_budget read_distance_i 1470 50
    # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_5584_
    set_port_budget read_row_next_i 1640 70
    # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5594_
    set_port_budget read_valid_i 1460 50
    # result_o: earliest required result_o[0] at u_deflate/u_lz_match/u_window/_4681_
    set_port_budget result_o 130 0
    # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4685_
    set_port_budget uncorrectable_o 220 40
    # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/gain113203
    set_port_budget write_group_i 320 40
    # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain41255
    set_port_budget write_i 730 120
    # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/gain117567
    set_port_budget write_slot_i 230 40
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # compare_group_i to result_o 642 of 2650 ps, limit_i to corrected_o 343 of 1900 ps, limit_i to
    # uncorrectable_o 351 of 1850 ps, write_group_i to result_o 648 of 2550 ps
  }
  abz_lz_select {
    # adv_i: latest adv_i from u_deflate/u_lz_match/gain55275
    set_port_budget adv_i 580 130
    # cmp_ctl_i: latest cmp_ctl_i[138] from u_deflate/u_lz_match/_05735_
    set_port_budget cmp_ctl_i 120 40
    # cmp_cut_o: earliest required cmp_cut_o at u_deflate/u_lz_match/u_window/_3819_
    set_port_budget cmp_cut_o 1120 100
    # cont_i: latest cont_i from u_deflate/u_lz_match/u_window/_2758_
    set_port_budget cont_i 110 40
    # cont_o: earliest required cont_o[47] at u_deflate/u_lz_match/u_window/_3375_
    set_port_budget cont_o 660 -10
    # ecc_err_i: latest ecc_err_i from u_deflate/u_lz_match/u_window/_2757_
    set_port_budget ecc_err_i 110 40
    # grp_o: earliest required grp_o[85] at u_deflate/u_lz_match/u_outq.u_grp_fifo/gain36690
    set_port_budget grp_o 100 -50
    # grp_push_o: earliest required grp_push_o at u_deflate/u_lz_match/u_outq.u_grp_fifo/_2455_
    set_port_budget grp_push_o 400 30
    # len_i: latest len_i[41] from u_deflate/u_lz_match/u_window/_2876_
    set_port_budget len_i 130 40
    # len_o: earliest required len_o[3] at u_deflate/u_lz_match/gain25396
    set_port_budget len_o 180 10
    # len_push_o: earliest required len_push_o at u_deflate/u_lz_match/_06984_
    set_port_budget len_push_o 320 20
    # out_ctl_i: latest out_ctl_i[140] from u_deflate/u_lz_match/_05709_
    set_port_budget out_ctl_i 140 40
    # sel_ctl_i: latest sel_ctl_i[140] from u_deflate/u_lz_match/_05723_
    set_port_budget sel_ctl_i 120 40
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # adv_i to grp_push_o 181 of 2020 ps, cmp_ctl_i to cmp_cut_o 241 of 1760 ps, cont_i to cont_o
    # 970 of 2230 ps, cont_i to grp_o 542 of 2790 ps, ecc_err_i to grp_o 389 of 2790 ps, len_i to
    # cont_o 975 of 2210 ps, len_i to grp_o 579 of 2770 ps, len_i to len_o 574 of 2690 ps, len_i to
    # len_push_o 527 of 2550 ps, out_ctl_i to grp_o 389 of 2760 ps, out_ctl_i to grp_push_o 106 of
    # 2460 ps, sel_ctl_i to grp_o 454 of 2780 ps
  }
  abz_tok_hist {
    # cnt_bank_i: latest cnt_bank_i from u_deflate/u_tok_buf/_3222_
    set_port_budget cnt_bank_i 140 50
    # cnt_bytes_i: latest cnt_bytes_i[15] from u_deflate/gain111773
    set_port_budget cnt_bytes_i 180 60
    # cnt_lit_i: latest cnt_lit_i[0] from u_deflate/u_tok_buf/_6692_
    set_port_budget cnt_lit_i 360 60
    # cnt_match_i: latest cnt_match_i[2] from u_deflate/gain111791
    set_port_budget cnt_match_i 170 50
    # cnt_starts_i: latest cnt_starts_i[45] from u_deflate/u_tok_buf/gain55286
    set_port_budget cnt_starts_i 570 50
    # cnt_valid_i: latest cnt_valid_i from u_deflate/u_tok_buf/_5307_
    set_port_budget cnt_valid_i 700 160
    # hist_rd_dist_cnt_o: earliest required hist_rd_dist_cnt_o[16] at
    # u_deflate/u_huff_tree/dist_cnt_q[16]$_DFF_P_
    set_port_budget hist_rd_dist_cnt_o 30 -10
    # hist_rd_dist_sym_i: latest hist_rd_dist_sym_i[0] from u_deflate/u_huff_tree/_06615_
    set_port_budget hist_rd_dist_sym_i 260 50
    # hist_rd_en_i: latest hist_rd_en_i from u_deflate/gain85241
    set_port_budget hist_rd_en_i 300 90
    # hist_rd_ll_cnt_o: earliest required hist_rd_ll_cnt_o[7] at
    # u_deflate/u_huff_tree/ll_cnt_q[7]$_DFF_P_
    set_port_budget hist_rd_ll_cnt_o 30 -10
    # hist_rd_ll_sym_i: latest hist_rd_ll_sym_i[4] from u_deflate/u_huff_tree/_05199_
    set_port_budget hist_rd_ll_sym_i 150 50
    # hist_release_i: latest hist_release_i from u_deflate/u_tok_buf/gain77392
    set_port_budget hist_release_i 310 60
    # init_done_o: earliest required init_done_o at u_deflate/u_tok_buf/_3412_
    set_port_budget init_done_o 1100 50
    # rd_bank_i: latest rd_bank_i from u_deflate/u_tok_buf/_3728_
    set_port_budget rd_bank_i 140 50
  }
  abz_huff_hdr {
    # cl_first_code_i: latest cl_first_code_i[30] from
    # u_deflate/u_huff_tree/u_cl_build.u_canon/first_code_o[30]$_DFF_P_
    set_port_budget cl_first_code_i 110 40
    # cl_rd_len_i: latest cl_rd_len_i[1] from u_deflate/u_huff_tree/u_cl_build.u_rank/_2044_
    set_port_budget cl_rd_len_i 510 50
    # cl_rd_sym_o: earliest required cl_rd_sym_o[0] at
    # u_deflate/u_huff_tree/u_cl_build.u_rank/gain60089
    set_port_budget cl_rd_sym_o 400 20
    # done_o: earliest required done_o at u_deflate/u_huff_tree/_06220_
    set_port_budget done_o 220 60
    # hdist_i: latest hdist_i[0] from u_deflate/u_huff_tree/_05194_
    set_port_budget hdist_i 160 40
    # hdr_bits_o: earliest required hdr_bits_o[0] at u_deflate/u_huff_tree/_05247_
    set_port_budget hdr_bits_o 900 10
    # hlit_i: latest hlit_i[0] from u_deflate/u_huff_tree/_05337_
    set_port_budget hlit_i 150 40
    # item_count_i: latest item_count_i[0] from u_deflate/u_huff_tree/gain93418
    set_port_budget item_count_i 240 50
    # item_rd_en_o: earliest required item_rd_en_o at u_deflate/u_huff_tree/u_pass/_09796_
    set_port_budget item_rd_en_o 270 10
    # item_rd_i: latest item_rd_i[25] from u_deflate/u_huff_tree/gain84614
    set_port_budget item_rd_i 360 60
    # item_rd_row_o: earliest required item_rd_row_o[2] at u_deflate/u_huff_tree/u_pass/_09811_
    set_port_budget item_rd_row_o 330 -20
    # start_i: latest start_i from u_deflate/u_huff_tree/_09969_
    set_port_budget start_i 260 60
    # word_addr_o: earliest required word_addr_o[2] at u_deflate/u_huff_tree/_05750_
    set_port_budget word_addr_o 520 0
    # word_o: earliest required word_o[18] at u_deflate/u_huff_tree/_05852_
    set_port_budget word_o 260 -20
    # word_valid_o: earliest required word_valid_o at u_deflate/u_huff_tree/_05443_
    set_port_budget word_valid_o 780 -10
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # item_count_i to item_rd_en_o 420 of 2490 ps, start_i to cl_rd_sym_o 224 of 2340 ps
  }
  abz_huff_pass {
    # body_bits_o: earliest required body_bits_o[0] at u_deflate/u_huff_tree/_05247_
    set_port_budget body_bits_o 900 20
    # cl_freq_o: earliest required cl_freq_o[86] at u_deflate/u_huff_tree/_06398_
    set_port_budget cl_freq_o 1030 70
    # code_rd_data_o: earliest required code_rd_data_o[35] at u_deflate/u_huff_tree/_09874_
    set_port_budget code_rd_data_o 90 10
    # code_rd_en_i: latest code_rd_en_i from u_deflate/u_huff_tree/_09352_
    set_port_budget code_rd_en_i 590 100
    # code_rd_pair_i: latest code_rd_pair_i[1] from u_deflate/u_huff_tree/_05153_
    set_port_budget code_rd_pair_i 140 40
    # dist_count_i: latest dist_count_i[4] from u_deflate/u_huff_tree/_05350_
    set_port_budget dist_count_i 280 50
    # dist_rd_len_i: latest dist_rd_len_i[6] from u_deflate/u_huff_tree/u_dist_build.u_rank/_5383_
    set_port_budget dist_rd_len_i 580 60
    # dist_rd_sym_o: earliest required dist_rd_sym_o[1] at u_deflate/u_huff_tree/gain55317
    set_port_budget dist_rd_sym_o 410 10
    # done_o: earliest required done_o at u_deflate/u_huff_tree/gain124073
    set_port_budget done_o 700 30
    # freq_dist_i: latest freq_dist_i[12] from u_deflate/u_huff_tree/gain129566
    set_port_budget freq_dist_i 180 50
    # freq_ll_i: latest freq_ll_i[10] from u_deflate/u_huff_tree/gain129490
    set_port_budget freq_ll_i 140 50
    # freq_sym_i: latest freq_sym_i[4] from u_deflate/u_huff_tree/gain65008
    set_port_budget freq_sym_i 480 60
    # freq_wr_i: latest freq_wr_i from u_deflate/u_huff_tree/gain93875
    set_port_budget freq_wr_i 270 110
    # item_count_o: earliest required item_count_o[3] at u_deflate/u_huff_tree/u_hdr/_06770_
    set_port_budget item_count_o 730 20
    # item_rd_en_i: latest item_rd_en_i from u_deflate/u_huff_tree/u_hdr/_12561_
    set_port_budget item_rd_en_i 620 60
    # item_rd_o: earliest required item_rd_o[20] at u_deflate/u_huff_tree/gain84610
    set_port_budget item_rd_o 1020 20
    # item_rd_row_i: latest item_rd_row_i[4] from u_deflate/u_huff_tree/u_hdr/_06714_
    set_port_budget item_rd_row_i 390 70
    # ll_count_i: latest ll_count_i[9] from u_deflate/u_huff_tree/_10085_
    set_port_budget ll_count_i 420 50
    # ll_first_code_i: latest ll_first_code_i[116] from
    # u_deflate/u_huff_tree/u_ll_build.u_canon/first_code_o[116]$_DFF_P_
    set_port_budget ll_first_code_i 110 40
    # ll_rd_len_i: latest ll_rd_len_i[2] from u_deflate/u_huff_tree/u_ll_build.u_rank/_10063_
    set_port_budget ll_rd_len_i 590 70
    # ll_rd_sym_o: earliest required ll_rd_sym_o[2] at
    # u_deflate/u_huff_tree/u_ll_build.u_rank/g_rank_port[0].u_rank/_06541_
    set_port_budget ll_rd_sym_o 480 20
    # pairs_written_o: earliest required pairs_written_o[0] at u_deflate/u_huff_tree/_09323_
    set_port_budget pairs_written_o 690 30
    # start_i: latest start_i from u_deflate/u_huff_tree/_06187_
    set_port_budget start_i 400 100
  }
  abz_cmd_queue {
    # cfg_i: latest cfg_i[35] from u_cmd.u_regs/_10955_
    set_port_budget cfg_i 130 40
    # discard_i: latest discard_i from u_cmd.u_cpl/_17101_
    set_port_budget discard_i 640 110
    # dispatch_i: latest dispatch_i from u_cmd.u_dispatch/_10122_
    set_port_budget dispatch_i 1250 120
    # dispatch_ok_o: earliest required dispatch_ok_o at u_cmd.u_dispatch/gain86657
    set_port_budget dispatch_ok_o 1320 80
    # engine_enable_i: latest engine_enable_i from u_cmd.u_regs/_09740_
    set_port_budget engine_enable_i 140 50
    # evt_data_i: latest evt_data_i[0] from gain86454
    set_port_budget evt_data_i 340 70
    # evt_kind_i: latest evt_kind_i[1] from gain30081
    set_port_budget evt_kind_i 770 80
    # evt_valid_i: latest evt_valid_i from _31_
    set_port_budget evt_valid_i 740 90
    # fetch_done_i: latest fetch_done_i from u_cmd.u_fetch/_09997_
    set_port_budget fetch_done_i 560 90
    # fetch_err_i: latest fetch_err_i from gain86472
    set_port_budget fetch_err_i 360 70
    # fetch_idx_o: earliest required fetch_idx_o[0] at u_cmd.u_fetch/_11232_
    set_port_budget fetch_idx_o 620 70
    # fetch_issue_i: latest fetch_issue_i from u_cmd.u_fetch/_10014_
    set_port_budget fetch_issue_i 800 90
    # fetch_want_o: earliest required fetch_want_o at u_cmd.u_fetch/gain86658
    set_port_budget fetch_want_o 530 50
    # irq_o: earliest required irq_o at u_cmd.u_regs/_19049_
    set_port_budget irq_o 310 90
    # jobs_i: latest jobs_i[0] from u_cmd.u_cpl/_13695_
    set_port_budget jobs_i 150 50
    # rec_busy_i: latest rec_busy_i from u_cmd.u_cpl/_13320_
    set_port_budget rec_busy_i 130 40
    # rec_fail_i: latest rec_fail_i from u_cmd.u_cpl/_17088_
    set_port_budget rec_fail_i 700 120
    # rec_fail_slot_i: latest rec_fail_slot_i[14] from u_cmd.u_cpl/_17169_
    set_port_budget rec_fail_slot_i 510 80
    # rec_mode_o: earliest required rec_mode_o[1] at gain130567
    set_port_budget rec_mode_o 1480 30
    # rec_ok_i: latest rec_ok_i from u_cmd.u_cpl/_17079_
    set_port_budget rec_ok_i 470 90
    # resv_phase_o: earliest required resv_phase_o at u_cmd.u_dispatch/_17594_
    set_port_budget resv_phase_o 250 50
    # resv_slot_o: earliest required resv_slot_o[2] at u_cmd.u_dispatch/_10548_
    set_port_budget resv_slot_o 260 50
    # sq_next_o: earliest required sq_next_o[14] at u_cmd.u_dispatch/_10194_
    set_port_budget sq_next_o 250 50
    # stat_o: earliest required stat_o[122] at u_cmd.u_regs/_11175_
    set_port_budget stat_o 910 0
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # cfg_i to sq_next_o 196 of 2620 ps, engine_enable_i to dispatch_ok_o 34 of 1540 ps,
    # engine_enable_i to fetch_want_o 86 of 2330 ps, jobs_i to dispatch_ok_o 107 of 1530 ps, jobs_i
    # to stat_o 157 of 1940 ps
  }
  abz_cmd_fetch {
    # cfg_i: latest cfg_i[468] from u_cmd.u_regs/_10713_
    set_port_budget cfg_i 120 40
    # done_o: earliest required done_o[7] at u_cmd.g_queue[7].g_present.u_queue/_2988_
    set_port_budget done_o 400 10
    # err_o: earliest required err_o at gain86472
    set_port_budget err_o 430 70
    # head_o: earliest required head_o[1794] at gain130240
    set_port_budget head_o 1340 20
    # idle_o: earliest required idle_o at _35_
    set_port_budget idle_o 100 0
    # idx_i: latest idx_i[96] from u_cmd.g_queue[6].g_present.u_queue/_1844_
    set_port_budget idx_i 150 40
    # issue_o: earliest required issue_o[0] at u_cmd.g_queue[0].g_present.u_queue/_3309_
    set_port_budget issue_o 60 0
    # sqe_i: latest sqe_i[8] from gain121867
    set_port_budget sqe_i 130 40
    # sqe_ready_o: earliest required sqe_ready_o at u_dma_rd/g_sqe.u_sqe/_4695_
    set_port_budget sqe_ready_o 740 40
    # sqe_req_o: earliest required sqe_req_o[23] at u_dma_rd/g_sqe.u_sqe/_2947_
    set_port_budget sqe_req_o 690 0
    # sqe_req_ready_i: latest sqe_req_ready_i from u_dma_rd/g_sqe.u_sqe/_2958_
    set_port_budget sqe_req_ready_i 260 80
    # sqe_req_valid_o: earliest required sqe_req_valid_o at u_dma_rd/g_sqe.u_sqe/_2959_
    set_port_budget sqe_req_valid_o 530 50
    # sqe_valid_i: latest sqe_valid_i from u_dma_rd/g_sqe.u_sqe/_5193_
    set_port_budget sqe_valid_i 190 60
    # want_i: latest want_i[3] from u_cmd.g_queue[3].g_present.u_queue/_3297_
    set_port_budget want_i 320 60
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # sqe_i to done_o 332 of 2470 ps, sqe_i to err_o 226 of 2440 ps, sqe_valid_i to done_o 332 of
    # 2410 ps, want_i to issue_o 431 of 2620 ps
  }
  abz_cmd_dispatch {
    # alloc_o: earliest required alloc_o[82] at gain8995
    set_port_budget alloc_o 460 10
    # alloc_valid_o: earliest required alloc_valid_o at gain33661
    set_port_budget alloc_valid_o 500 20
    # cdst_req_o: earliest required cdst_req_o[33] at u_dma_wr/u_cout/_23925_
    set_port_budget cdst_req_o 770 0
    # cdst_req_ready_i: latest cdst_req_ready_i from u_dma_wr/u_cout/_18326_
    set_port_budget cdst_req_ready_i 580 80
    # cdst_req_valid_o: earliest required cdst_req_valid_o at u_dma_wr/u_cout/_23809_
    set_port_budget cdst_req_valid_o 610 10
    # cjob_o: earliest required cjob_o[0] at u_verify/_09818_
    set_port_budget cjob_o 560 10
    # cjob_ready_i: latest cjob_ready_i from u_verify/_09363_
    set_port_budget cjob_ready_i 380 80
    # cjob_valid_o: earliest required cjob_valid_o at u_verify/_04428_
    set_port_budget cjob_valid_o 430 30
    # csrc_req_o: earliest required csrc_req_o[8] at u_dma_rd/_1560_
    set_port_budget csrc_req_o 1100 0
    # csrc_req_ready_i: latest csrc_req_ready_i from u_dma_rd/u_csrc.u_walk/_3521_
    set_port_budget csrc_req_ready_i 480 70
    # csrc_req_valid_o: earliest required csrc_req_valid_o at u_dma_rd/_1566_
    set_port_budget csrc_req_valid_o 1020 10
    # ddst_req_o: earliest required ddst_req_o[33] at u_dma_wr/g_dout.u_dout/_24297_
    set_port_budget ddst_req_o 770 0
    # ddst_req_ready_i: latest ddst_req_ready_i from u_dma_wr/g_dout.u_dout/_18569_
    set_port_budget ddst_req_ready_i 580 70
    # ddst_req_valid_o: earliest required ddst_req_valid_o at u_dma_wr/g_dout.u_dout/_23877_
    set_port_budget ddst_req_valid_o 610 10
    # dispatch_o: earliest required dispatch_o[5] at u_cmd.g_queue[5].g_present.u_queue/_2890_
    set_port_budget dispatch_o 390 30
    # dispatch_ok_i: latest dispatch_ok_i[6] from u_cmd.g_queue[6].g_present.u_queue/_3300_
    set_port_budget dispatch_ok_i 270 60
    # djob_o: earliest required djob_o[1] at u_verify/_06234_
    set_port_budget djob_o 840 30
    # djob_ready_i: latest djob_ready_i from u_verify/_09366_
    set_port_budget djob_ready_i 780 70
    # djob_valid_o: earliest required djob_valid_o at u_verify/_05926_
    set_port_budget djob_valid_o 1060 20
    # dsrc_req_o: earliest required dsrc_req_o[33] at u_dma_rd/g_dsrc.u_dsrc.u_walk/_2061_
    set_port_budget dsrc_req_o 740 0
    # dsrc_req_ready_i: latest dsrc_req_ready_i from u_dma_rd/g_dsrc.u_dsrc.u_walk/_3521_
    set_port_budget dsrc_req_ready_i 450 70
    # dsrc_req_valid_o: earliest required dsrc_req_valid_o at u_dma_rd/g_dsrc.u_dsrc.u_walk/_2067_
    set_port_budget dsrc_req_valid_o 570 10
    # head_i: latest head_i[2870] from gain130237
    set_port_budget head_i 140 40
    # idle_o: earliest required idle_o at _35_
    set_port_budget idle_o 100 0
    # resv_phase_i: latest resv_phase_i[7] from u_cmd.g_queue[7].g_present.u_queue/_1702_
    set_port_budget resv_phase_i 120 40
    # resv_slot_i: latest resv_slot_i[33] from u_cmd.g_queue[2].g_present.u_queue/_1785_
    set_port_budget resv_slot_i 160 40
    # sq_next_i: latest sq_next_i[95] from u_cmd.g_queue[5].g_present.u_queue/_3302_
    set_port_budget sq_next_i 630 60
    # tags_free_i: latest tags_free_i[3] from gain130268
    set_port_budget tags_free_i 130 30
    # weight_i: latest weight_i[46] from u_cmd.u_regs/_10133_
    set_port_budget weight_i 120 40
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # dispatch_ok_i to alloc_o 253 of 2270 ps, head_i to alloc_o 261 of 2400 ps, head_i to
    # alloc_valid_o 370 of 2360 ps, tags_free_i to alloc_o 1091 of 2410 ps, tags_free_i to
    # alloc_valid_o 472 of 2370 ps, tags_free_i to dispatch_o 1016 of 2480 ps
  }
  abz_cmd_cpl {
    # alloc_i: latest alloc_i[74] from u_cmd.u_dispatch/_17892_
    set_port_budget alloc_i 1320 60
    # alloc_valid_i: latest alloc_valid_i from gain33661
    set_port_budget alloc_valid_i 720 190
    # cdone_i: latest cdone_i[136] from u_verify/_05174_
    set_port_budget cdone_i 860 80
    # cdone_ready_o: earliest required cdone_ready_o at gain120386
    set_port_budget cdone_ready_o 450 20
    # cdone_valid_i: latest cdone_valid_i from u_verify/_09343_
    set_port_budget cdone_valid_i 660 60
    # cfg_i: latest cfg_i[1115] from u_cmd.u_regs/_10017_
    set_port_budget cfg_i 120 40
    # cwr_done_i: latest cwr_done_i[36] from u_dma_wr/u_cout/_11884_
    set_port_budget cwr_done_i 120 40
    # cwr_done_ready_o: earliest required cwr_done_ready_o at u_dma_wr/u_cout/_18021_
    set_port_budget cwr_done_ready_o 370 -10
    # cwr_done_valid_i: latest cwr_done_valid_i from u_dma_wr/u_cout/_11878_
    set_port_budget cwr_done_valid_i 150 50
    # ddone_i: latest ddone_i[133] from u_verify/_09811_
    set_port_budget ddone_i 380 60
    # ddone_ready_o: earliest required ddone_ready_o at u_verify/_04513_
    set_port_budget ddone_ready_o 280 30
    # ddone_valid_i: latest ddone_valid_i from u_verify/_09340_
    set_port_budget ddone_valid_i 300 70
    # discard_o: earliest required discard_o[5] at u_cmd.g_queue[5].g_present.u_queue/_3138_
    set_port_budget discard_o 360 10
    # dwr_done_i: latest dwr_done_i[36] from u_dma_wr/g_dout.u_dout/_12070_
    set_port_budget dwr_done_i 120 40
    # dwr_done_ready_o: earliest required dwr_done_ready_o at u_dma_wr/g_dout.u_dout/_17520_
    set_port_budget dwr_done_ready_o 370 -10
    # dwr_done_valid_i: latest dwr_done_valid_i from u_dma_wr/g_dout.u_dout/_12064_
    set_port_budget dwr_done_valid_i 140 50
    # idle_o: earliest required idle_o at _35_
    set_port_budget idle_o 100 0
    # jobs_o: earliest required jobs_o[3] at u_cmd.g_queue[0].g_present.u_queue/_3298_
    set_port_budget jobs_o 1440 50
    # rec_busy_o: earliest required rec_busy_o[0] at u_cmd.g_queue[0].g_present.u_queue/_2337_
    set_port_budget rec_busy_o 830 170
    # rec_done_i: latest rec_done_i[42] from u_dma_wr/g_rec.u_rec/_12075_
    set_port_budget rec_done_i 120 40
    # rec_done_ready_o: earliest required rec_done_ready_o at u_dma_wr/g_rec.u_rec/_17520_
    set_port_budget rec_done_ready_o 370 -10
    # rec_done_valid_i: latest rec_done_valid_i from u_dma_wr/g_rec.u_rec/_12064_
    set_port_budget rec_done_valid_i 140 50
    # rec_fail_o: earliest required rec_fail_o[5] at u_cmd.g_queue[5].g_present.u_queue/_3004_
    set_port_budget rec_fail_o 330 50
    # rec_fail_slot_o: earliest required rec_fail_slot_o[15] at
    # u_cmd.g_queue[1].g_present.u_queue/_3027_
    set_port_budget rec_fail_slot_o 130 30
    # rec_mode_i: latest rec_mode_i[14] from u_cmd.g_queue[7].g_present.u_queue/_1928_
    set_port_budget rec_mode_i 190 50
    # rec_o: earliest required rec_o[55] at gain130260
    set_port_budget rec_o 970 10
    # rec_ok_o: earliest required rec_ok_o[7] at u_cmd.g_queue[7].g_present.u_queue/gain56620
    set_port_budget rec_ok_o 720 30
    # rec_ready_i: latest rec_ready_i from u_dma_wr/g_rec.u_rec/_24177_
    set_port_budget rec_ready_i 1110 70
    # rec_req_o: earliest required rec_req_o[60] at u_dma_wr/g_rec.u_rec/_24324_
    set_port_budget rec_req_o 130 0
    # rec_req_ready_i: latest rec_req_ready_i from u_dma_wr/g_rec.u_rec/_18569_
    set_port_budget rec_req_ready_i 210 70
    # rec_req_valid_o: earliest required rec_req_valid_o at u_dma_wr/g_rec.u_rec/_18668_
    set_port_budget rec_req_valid_o 310 10
    # rec_valid_o: earliest required rec_valid_o at u_dma_wr/g_rec.u_rec/_15437_
    set_port_budget rec_valid_o 750 20
    # tags_free_o: earliest required tags_free_o[5] at gain130266
    set_port_budget tags_free_o 1640 30
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # rec_done_i to discard_o 543 of 2520 ps, rec_done_i to rec_fail_o 539 of 2550 ps, rec_done_i to
    # rec_fail_slot_o 351 of 2750 ps, rec_done_i to rec_ok_o 370 of 2160 ps
  }
  abz_cmd_regs {
    # axi_idle_i: latest axi_idle_i from _22_
    set_port_budget axi_idle_i 590 70
    # ecc_corr_cnt_i: latest ecc_corr_cnt_i[88] from u_integrity/_1044_
    set_port_budget ecc_corr_cnt_i 160 40
    # ecc_inj_arm_o: earliest required ecc_inj_arm_o[5] at u_integrity/_1826_
    set_port_budget ecc_inj_arm_o 80 0
    # ecc_inj_dual_o: earliest required ecc_inj_dual_o at u_integrity/_1818_
    set_port_budget ecc_inj_dual_o 90 0
    # ecc_uncorr_cnt_i: latest ecc_uncorr_cnt_i[64] from u_integrity/_0957_
    set_port_budget ecc_uncorr_cnt_i 150 40
    # engine_enable_o: earliest required engine_enable_o at
    # u_cmd.g_queue[0].g_present.u_queue/_3300_
    set_port_budget engine_enable_o 1370 10
    # irq_i: latest irq_i[3] from u_cmd.g_queue[3].g_present.u_queue/_1697_
    set_port_budget irq_i 100 30
    # q_cfg_o: earliest required q_cfg_o[549] at u_cmd.u_dispatch/_09512_
    set_port_budget q_cfg_o 1140 10
    # q_stat_i: latest q_stat_i[367] from u_cmd.g_queue[2].g_present.u_queue/_3410_
    set_port_budget q_stat_i 310 40
    # quiescent_i: latest quiescent_i from _21_
    set_port_budget quiescent_i 100 40
    # reg_evt_o: earliest required reg_evt_o[3] at gain95226
    set_port_budget reg_evt_o 900 20
    # s_axil_araddr_i, s_axil_arready_o, s_axil_arvalid_i, s_axil_awaddr_i, s_axil_awready_o,
    # s_axil_awvalid_i, s_axil_bready_i, s_axil_bresp_o, s_axil_bvalid_o, s_axil_rdata_o,
    # s_axil_rready_i, s_axil_rresp_o, s_axil_rvalid_o, s_axil_wdata_i, s_axil_wready_o,
    # s_axil_wstrb_i, s_axil_wvalid_i meet only engine ports or constants, so the default budget
    # stays
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # q_stat_i to reg_evt_o 382 of 1790 ps
  }
  abz_rr_arb {
    # advance_i: latest advance_i from u_dma_rd/gain10257
    set_port_budget advance_i 1200 110
    # gnt_idx_o: earliest required gnt_idx_o[1] at u_dma_rd/_1875_
    set_port_budget gnt_idx_o 370 50
    # gnt_o: earliest required gnt_o[7] at u_dma_rd/_1824_
    set_port_budget gnt_o 690 10
    # req_i: latest req_i[3] from u_dma_rd/gain23382
    set_port_budget req_i 930 70
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # req_i to gnt_idx_o 359 of 1700 ps, req_i to gnt_o 417 of 1380 ps
  }
  abz_dma_rd_chan {
    # ar_gnt_i: latest ar_gnt_i from u_dma_rd/_1819_
    set_port_budget ar_gnt_i 1340 120
    # ar_o: earliest required ar_o[1] at u_dma_rd/_3054_
    set_port_budget ar_o 200 30
    # ar_req_o: earliest required ar_req_o at u_dma_rd/gain27322
    set_port_budget ar_req_o 1210 40
    # ext_abandon_o: earliest required ext_abandon_o at u_dma_rd/u_csrc.u_walk/_3511_
    set_port_budget ext_abandon_o 100 20
    # ext_dict_i: latest ext_dict_i from u_dma_rd/_1570_
    set_port_budget ext_dict_i 440 110
    # ext_i: latest ext_i[35] from u_dma_rd/_1727_
    set_port_budget ext_i 490 50
    # ext_ready_o: earliest required ext_ready_o at u_dma_rd/u_csrc.u_walk/_1781_
    set_port_budget ext_ready_o 570 0
    # ext_valid_i: latest ext_valid_i from u_dma_rd/_3080_
    set_port_budget ext_valid_i 480 80
    # idle_o: earliest required idle_o at u_dma_rd/_3038_
    set_port_budget idle_o 340 50
    # out_o: earliest required out_o[3] at gain121804
    set_port_budget out_o 490 0
    # out_ready_i: latest out_ready_i from u_deflate/u_lz_match/u_unpack/_5564_
    set_port_budget out_ready_i 240 60
    # out_valid_o: earliest required out_valid_o at u_deflate/u_lz_match/u_unpack/_2716_
    set_port_budget out_valid_o 370 30
    # r_data_i: latest r_data_i[255] from u_dma_rd/gain130831
    set_port_budget r_data_i 1080 130
    # r_valid_i: latest r_valid_i from u_dma_rd/_1872_
    set_port_budget r_valid_i 1150 90
    # abort_i, r_err_i meet only engine ports or constants, so the default budget stays
  }
  abz_dma_rd_pack {
    # err_abort_o: earliest required err_abort_o at u_dma_rd/u_csrc.u_data/_4293_
    set_port_budget err_abort_o 230 50
    # idle_o: earliest required idle_o at u_dma_rd/u_csrc.u_data/_4260_
    set_port_budget idle_o 380 60
    # item_i: latest item_i[13] from u_dma_rd/u_csrc.u_data/gain121840
    set_port_budget item_i 140 40
    # item_ready_o: earliest required item_ready_o at u_dma_rd/u_csrc.u_data/_2540_
    set_port_budget item_ready_o 610 -10
    # item_valid_i: latest item_valid_i from u_dma_rd/u_csrc.u_data/_2306_
    set_port_budget item_valid_i 130 50
    # job_done_o: earliest required job_done_o at u_dma_rd/u_csrc.u_data/_2614_
    set_port_budget job_done_o 290 0
    # out_o: earliest required out_o[3] at gain121804
    set_port_budget out_o 490 0
    # out_ready_i: latest out_ready_i from u_dma_rd/u_csrc.u_data/_4225_
    set_port_budget out_ready_i 300 50
    # out_valid_o: earliest required out_valid_o at u_dma_rd/u_csrc.u_data/_4257_
    set_port_budget out_valid_o 410 10
    # flush_i meets only engine ports or constants, so the default budget stays
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # item_i to err_abort_o 167 of 2630 ps, item_i to item_ready_o 338 of 2250 ps, item_i to
    # job_done_o 185 of 2570 ps, item_valid_i to err_abort_o 114 of 2640 ps, item_valid_i to
    # job_done_o 90 of 2580 ps, out_ready_i to err_abort_o 112 of 2470 ps, out_ready_i to job_done_o
    # 152 of 2410 ps
  }
  abz_dma_sg_walk {
    # ar_gnt_i: latest ar_gnt_i from u_dma_rd/_1817_
    set_port_budget ar_gnt_i 1360 120
    # ar_o: earliest required ar_o[0] at u_dma_rd/_1904_
    set_port_budget ar_o 180 30
    # ar_req_o: earliest required ar_req_o at u_dma_rd/gain23382
    set_port_budget ar_req_o 1160 30
    # ext_o: earliest required ext_o[16] at u_dma_rd/_1757_
    set_port_budget ext_o 800 -10
    # ext_ready_i: latest ext_ready_i from u_dma_rd/u_csrc.u_data/_2635_
    set_port_budget ext_ready_i 360 80
    # ext_valid_o: earliest required ext_valid_o at u_dma_rd/_3080_
    set_port_budget ext_valid_o 620 30
    # idle_o: earliest required idle_o at u_dma_rd/_3040_
    set_port_budget idle_o 270 30
    # r_data_i: latest r_data_i[254] from u_dma_rd/gain130835
    set_port_budget r_data_i 1080 130
    # r_err_i: latest r_err_i from u_dma_rd/gain130579
    set_port_budget r_err_i 1080 130
    # r_valid_i: latest r_valid_i from u_dma_rd/_1870_
    set_port_budget r_valid_i 1150 100
    # req_i: latest req_i[31] from u_cmd.u_dispatch/_17997_
    set_port_budget req_i 160 40
    # req_ready_o: earliest required req_ready_o at u_dma_rd/_3088_
    set_port_budget req_ready_o 100 -10
    # req_valid_i: latest req_valid_i from u_dma_rd/_3084_
    set_port_budget req_valid_i 400 60
    # stop_i: latest stop_i from u_dma_rd/u_csrc.u_data/_4261_
    set_port_budget stop_i 320 50
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # ext_ready_i to req_ready_o 122 of 2540 ps, req_i to req_ready_o 283 of 2740 ps
  }
  abz_dma_wr_chan {
    # aw_drop_o: earliest required aw_drop_o at u_dma_wr/gain80774
    set_port_budget aw_drop_o 680 30
    # aw_gnt_i: latest aw_gnt_i from u_dma_wr/u_arb/_47_
    set_port_budget aw_gnt_i 1240 80
    # aw_o: earliest required aw_o[1] at u_dma_wr/_7548_
    set_port_budget aw_o 150 10
    # aw_req_o: earliest required aw_req_o at u_dma_wr/_6981_
    set_port_budget aw_req_o 590 30
    # b_valid_i: latest b_valid_i from u_dma_wr/_6964_
    set_port_budget b_valid_i 1120 60
    # done_o: earliest required done_o[42] at u_cmd.u_cpl/_24361_
    set_port_budget done_o 320 10
    # done_ready_i: latest done_ready_i from u_cmd.u_cpl/_26494_
    set_port_budget done_ready_i 210 80
    # done_valid_o: earliest required done_valid_o at u_cmd.u_cpl/_23940_
    set_port_budget done_valid_o 330 70
    # ext_i: latest ext_i[2] from u_dma_rd/g_dst_walks.u_ddst_walk/ext_o[2]$_DFFE_PP_
    set_port_budget ext_i 110 40
    # ext_ready_o: earliest required ext_ready_o at u_dma_rd/g_dst_walks.u_ddst_walk/_1781_
    set_port_budget ext_ready_o 600 0
    # ext_valid_i: latest ext_valid_i from u_dma_rd/g_dst_walks.u_ddst_walk/_3508_
    set_port_budget ext_valid_i 150 50
    # idle_o: earliest required idle_o at u_dma_wr/_7596_
    set_port_budget idle_o 310 40
    # in_i: latest in_i[259] from u_verify/_10196_
    set_port_budget in_i 380 60
    # in_ready_o: earliest required in_ready_o at u_verify/_04496_
    set_port_budget in_ready_o 250 30
    # in_valid_i: latest in_valid_i from u_verify/_09388_
    set_port_budget in_valid_i 290 70
    # req_i: latest req_i[116] from u_cmd.u_dispatch/_08879_
    set_port_budget req_i 110 40
    # req_ready_o: earliest required req_ready_o at u_cmd.u_dispatch/_17785_
    set_port_budget req_ready_o 70 0
    # req_valid_i: latest req_valid_i from u_cmd.u_dispatch/_08887_
    set_port_budget req_valid_i 130 50
    # w_o: earliest required w_o[287] at u_dma_wr/_7659_
    set_port_budget w_o 190 50
    # w_ready_i: latest w_ready_i from u_dma_wr/_6941_
    set_port_budget w_ready_i 460 90
    # w_valid_o: earliest required w_valid_o at u_dma_wr/_6081_
    set_port_budget w_valid_o 420 50
    # walk_o: earliest required walk_o[33] at u_dma_rd/g_dst_walks.u_ddst_walk/_2061_
    set_port_budget walk_o 740 0
    # walk_ready_i: latest walk_ready_i from u_dma_rd/g_dst_walks.u_ddst_walk/_3521_
    set_port_budget walk_ready_i 520 70
    # walk_valid_o: earliest required walk_valid_o at u_dma_rd/g_dst_walks.u_ddst_walk/_2067_
    set_port_budget walk_valid_o 570 10
    # b_err_i meets only engine ports or constants, so the default budget stays
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # in_valid_i to in_ready_o 286 of 2460 ps, req_i to walk_o 21 of 2150 ps, req_valid_i to
    # req_ready_o 75 of 2800 ps, req_valid_i to walk_valid_o 23 of 2300 ps, walk_ready_i to
    # req_ready_o 76 of 2410 ps
  }
  abz_verify {
    # cdone_o: earliest required cdone_o[139] at u_cmd.u_cpl/gain18049
    set_port_budget cdone_o 410 30
    # cdone_ready_i: latest cdone_ready_i from gain120386
    set_port_budget cdone_ready_i 180 70
    # cdone_valid_o: earliest required cdone_valid_o at u_cmd.u_cpl/_25862_
    set_port_budget cdone_valid_o 380 30
    # cjob_i: latest cjob_i[118] from u_cmd.u_dispatch/_17902_
    set_port_budget cjob_i 140 40
    # cjob_ready_o: earliest required cjob_ready_o at u_cmd.u_dispatch/_17609_
    set_port_budget cjob_ready_o 70 -10
    # cjob_valid_i: latest cjob_valid_i from u_cmd.u_dispatch/_08905_
    set_port_budget cjob_valid_i 130 50
    # cout_o: earliest required cout_o[9] at u_dma_wr/u_cout/_17280_
    set_port_budget cout_o 1190 10
    # cout_ready_i: latest cout_ready_i from u_dma_wr/u_cout/_23806_
    set_port_budget cout_ready_i 1010 80
    # cout_valid_o: earliest required cout_valid_o at gain43339
    set_port_budget cout_valid_o 860 40
    # ddone_o: earliest required ddone_o[138] at u_cmd.u_cpl/gain70927
    set_port_budget ddone_o 390 20
    # ddone_ready_i: latest ddone_ready_i from u_cmd.u_cpl/_26493_
    set_port_budget ddone_ready_i 210 80
    # ddone_valid_o: earliest required ddone_valid_o at u_cmd.u_cpl/_25863_
    set_port_budget ddone_valid_o 380 30
    # def_done_i: latest def_done_i[136] from u_deflate/u_enc/u_pack/_09577_
    set_port_budget def_done_i 380 70
    # def_done_ready_o: earliest required def_done_ready_o at u_deflate/u_enc/u_pack/_09526_
    set_port_budget def_done_ready_o 240 20
    # def_done_valid_i: latest def_done_valid_i from u_deflate/u_enc/u_pack/_10615_
    set_port_budget def_done_valid_i 220 80
    # def_job_o: earliest required def_job_o[0] at u_deflate/gain95445
    set_port_budget def_job_o 530 10
    # def_job_ready_i: latest def_job_ready_i from u_deflate/_15973_
    set_port_budget def_job_ready_i 360 60
    # def_job_valid_o: earliest required def_job_valid_o at u_deflate/_15971_
    set_port_budget def_job_valid_o 340 20
    # def_out_i: latest def_out_i[8] from u_deflate/u_enc/u_pack/u_beat_fifo/_9277_
    set_port_budget def_out_i 130 50
    # def_out_ready_o: earliest required def_out_ready_o at
    # u_deflate/u_enc/u_pack/u_beat_fifo/_4237_
    set_port_budget def_out_ready_o 410 50
    # def_out_valid_i: latest def_out_valid_i from u_deflate/u_enc/u_pack/u_beat_fifo/_4271_
    set_port_budget def_out_valid_i 360 130
    # djob_i: latest djob_i[111] from u_cmd.u_dispatch/_18050_
    set_port_budget djob_i 140 40
    # djob_ready_o: earliest required djob_ready_o at u_cmd.u_dispatch/_17783_
    set_port_budget djob_ready_o 70 -10
    # djob_valid_i: latest djob_valid_i from u_cmd.u_dispatch/_08889_
    set_port_budget djob_valid_i 130 50
    # dout_o: earliest required dout_o[9] at u_dma_wr/g_dout.u_dout/_17568_
    set_port_budget dout_o 1130 10
    # dout_ready_i: latest dout_ready_i from u_dma_wr/g_dout.u_dout/_24177_
    set_port_budget dout_ready_i 1110 70
    # dout_valid_o: earliest required dout_valid_o at u_dma_wr/g_dout.u_dout/_15437_
    set_port_budget dout_valid_o 740 20
    # dsrc_i: latest dsrc_i[8] from u_dma_rd/g_dsrc.u_dsrc.u_data/u_pack/out_o[8]$_SDFFE_PP1P_
    set_port_budget dsrc_i 110 40
    # dsrc_ready_o: earliest required dsrc_ready_o at u_dma_rd/g_dsrc.u_dsrc.u_data/_4289_
    set_port_budget dsrc_ready_o 940 30
    # dsrc_valid_i: latest dsrc_valid_i from u_dma_rd/g_dsrc.u_dsrc.u_data/_4329_
    set_port_budget dsrc_valid_i 190 50
    # inf_done_i: latest inf_done_i[133] from u_inflate/_06466_
    set_port_budget inf_done_i 340 50
    # inf_done_ready_o: earliest required inf_done_ready_o at u_inflate/_06762_
    set_port_budget inf_done_ready_o 130 0
    # inf_done_valid_i: latest inf_done_valid_i from u_inflate/_11291_
    set_port_budget inf_done_valid_i 160 50
    # inf_job_o: earliest required inf_job_o[1] at u_inflate/u_dec/_08111_
    set_port_budget inf_job_o 790 10
    # inf_job_ready_i: latest inf_job_ready_i from u_inflate/u_dec/_15704_
    set_port_budget inf_job_ready_i 740 70
    # inf_job_valid_o: earliest required inf_job_valid_o at u_inflate/u_dec/_08119_
    set_port_budget inf_job_valid_o 560 40
    # inf_out_i: latest inf_out_i[259] from u_inflate/_05880_
    set_port_budget inf_out_i 350 50
    # inf_out_ready_o: earliest required inf_out_ready_o at u_inflate/_05839_
    set_port_budget inf_out_ready_o 150 10
    # inf_out_valid_i: latest inf_out_valid_i from u_inflate/_11295_
    set_port_budget inf_out_valid_i 150 50
    # inf_src_o: earliest required inf_src_o[10] at u_inflate/u_dec/u_src/_6698_
    set_port_budget inf_src_o 510 10
    # inf_src_ready_i: latest inf_src_ready_i from u_inflate/u_dec/u_src/_6935_
    set_port_budget inf_src_ready_i 310 50
    # inf_src_valid_o: earliest required inf_src_valid_o at u_inflate/u_dec/u_src/_3574_
    set_port_budget inf_src_valid_o 390 70
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # cjob_i to def_job_o 21 of 2330 ps, cjob_valid_i to def_job_valid_o 22 of 2530 ps, cout_ready_i
    # to def_out_ready_o 23 of 1580 ps, ddone_ready_i to inf_done_ready_o 58 of 2660 ps, def_done_i
    # to cdone_o 427 of 2210 ps, def_done_i to cdone_valid_o 245 of 2240 ps, def_done_i to
    # def_done_ready_o 370 of 2380 ps, def_job_ready_i to cjob_ready_o 23 of 2570 ps, def_out_i to
    # cout_o 21 of 1680 ps, def_out_valid_i to cout_valid_o 27 of 1780 ps, djob_i to inf_job_o 24 of
    # 2070 ps, djob_valid_i to djob_ready_o 126 of 2800 ps, djob_valid_i to inf_job_o 188 of 2080
    # ps, djob_valid_i to inf_job_valid_o 30 of 2310 ps, dout_ready_i to inf_out_ready_o 24 of 1740
    # ps, dsrc_i to inf_src_o 55 of 2380 ps, dsrc_valid_i to inf_src_valid_o 84 of 2420 ps,
    # inf_done_i to ddone_o 21 of 2270 ps, inf_done_valid_i to ddone_valid_o 23 of 2460 ps,
    # inf_job_ready_i to djob_ready_o 25 of 2190 ps, inf_out_i to dout_o 21 of 1520 ps,
    # inf_out_valid_i to dout_valid_o 23 of 2110 ps, inf_src_ready_i to dsrc_ready_o 26 of 1750 ps
  }
  abz_integrity {
    # corr_cnt_o: earliest required corr_cnt_o[63] at u_cmd.u_regs/_16120_
    set_port_budget corr_cnt_o 380 30
    # evt_i: latest evt_i[6] from u_deflate/u_tok_buf/_6819_
    set_port_budget evt_i 1210 40
    # inj_arm_i: latest inj_arm_i[5] from u_cmd.u_regs/_19112_
    set_port_budget inj_arm_i 110 40
    # inj_dual_i: latest inj_dual_i from u_cmd.u_regs/_09675_
    set_port_budget inj_dual_i 120 40
    # inj_o: earliest required inj_o[11] at _23_
    set_port_budget inj_o 150 0
    # uncorr_cnt_o: earliest required uncorr_cnt_o[52] at u_cmd.u_regs/_15786_
    set_port_budget uncorr_cnt_o 290 30
  }
  abz_lz_save_sum {
    # adler32_o: earliest required adler32_o[31] at u_deflate/u_lz_match/u_save/_22761_
    set_port_budget adler32_o 100 0
    # busy_o: earliest required busy_o at u_deflate/u_lz_match/u_save/_14263_
    set_port_budget busy_o 420 30
    # clear_i: latest clear_i from u_deflate/u_lz_match/u_save/gain102381
    set_port_budget clear_i 280 110
    # data_i: latest data_i[6] from u_deflate/u_lz_match/u_save/_12711_
    set_port_budget data_i 120 40
    # nbytes_i: latest nbytes_i[2] from u_deflate/u_lz_match/u_save/_12702_
    set_port_budget nbytes_i 140 40
    # valid_i: latest valid_i from u_deflate/u_lz_match/u_save/_24910_
    set_port_budget valid_i 1000 60
  }
  abz_inf_save {
    # addr_i: latest addr_i[63] from u_inflate/_12449_
    set_port_budget addr_i 830 70
    # adler32_o: earliest required adler32_o[31] at u_inflate/u_copy/_28407_
    set_port_budget adler32_o 70 0
    # busy_o: earliest required busy_o at u_inflate/u_copy/gain78497
    set_port_budget busy_o 580 20
    # ctx_o: earliest required ctx_o[9] at u_dma_wr/g_dctx.u_dctx.u_chan/gain87829
    set_port_budget ctx_o 1130 10
    # ctx_ready_i: latest ctx_ready_i from u_dma_wr/g_dctx.u_dctx.u_chan/_24015_
    set_port_budget ctx_ready_i 970 90
    # ctx_req_o: earliest required ctx_req_o[8] at u_dma_wr/_14523_
    set_port_budget ctx_req_o 1010 0
    # ctx_req_ready_i: latest ctx_req_ready_i from gain89023
    set_port_budget ctx_req_ready_i 320 80
    # ctx_req_valid_o: earliest required ctx_req_valid_o at u_dma_wr/g_dctx.u_dctx.u_chan/_18511_
    set_port_budget ctx_req_valid_o 400 10
    # ctx_valid_o: earliest required ctx_valid_o at u_dma_wr/g_dctx.u_dctx.u_chan/_12187_
    set_port_budget ctx_valid_o 830 30
    # done_o: earliest required done_o at u_inflate/u_copy/_22693_
    set_port_budget done_o 180 20
    # ecc_evt_o: earliest required ecc_evt_o[1] at u_inflate/u_copy/_29052_
    set_port_budget ecc_evt_o 70 0
    # end_i: latest end_i[2] from u_inflate/u_copy/gain97446
    set_port_budget end_i 280 40
    # len_i: latest len_i[14] from u_inflate/u_copy/_21514_
    set_port_budget len_i 520 50
    # rd_active_o: earliest required rd_active_o at u_inflate/u_copy/_15327_
    set_port_budget rd_active_o 410 10
    # rd_corrected_i: latest rd_corrected_i[0] from u_inflate/u_copy/_28868_
    set_port_budget rd_corrected_i 910 50
    # rd_data_i: latest rd_data_i[74] from u_inflate/u_copy/gen_hist[1].u_ram.u_dec/_595_
    set_port_budget rd_data_i 1010 70
    # rd_row_o: earliest required rd_row_o[10] at u_inflate/u_copy/_15413_
    set_port_budget rd_row_o 330 -10
    # rd_uncorrectable_i: latest rd_uncorrectable_i[1] from u_inflate/u_copy/_15082_
    set_port_budget rd_uncorrectable_i 950 50
    # start_i: latest start_i from u_inflate/u_copy/gain46875
    set_port_budget start_i 520 100
    # tag_i: latest tag_i[3] from u_inflate/u_copy/_14845_
    set_port_budget tag_i 120 40
    # tail_i: latest tail_i[49] from u_inflate/u_copy/_14966_
    set_port_budget tail_i 130 40
    # uncorrectable_o: earliest required uncorrectable_o at u_inflate/u_copy/_19979_
    set_port_budget uncorrectable_o 240 40
  }
  abz_lz_save {
    # adv_i: latest adv_i from u_deflate/u_lz_match/gain35503
    set_port_budget adv_i 720 160
    # corrected_i: latest corrected_i[3] from u_deflate/u_lz_match/u_window/g_lane[0].u_lane/_7222_
    set_port_budget corrected_i 870 70
    # ctx_o: earliest required ctx_o[10] at u_dma_wr/g_cctx.u_cctx.u_chan/_18018_
    set_port_budget ctx_o 1090 10
    # ctx_ready_i: latest ctx_ready_i from u_dma_wr/g_cctx.u_cctx.u_chan/_24015_
    set_port_budget ctx_ready_i 970 90
    # ctx_req_o: earliest required ctx_req_o[8] at u_dma_wr/_13336_
    set_port_budget ctx_req_o 1010 0
    # ctx_req_ready_i: latest ctx_req_ready_i from gain98018
    set_port_budget ctx_req_ready_i 250 80
    # ctx_req_valid_o: earliest required ctx_req_valid_o at u_dma_wr/g_cctx.u_cctx.u_chan/_24018_
    set_port_budget ctx_req_valid_o 400 10
    # ctx_valid_o: earliest required ctx_valid_o at u_dma_wr/g_cctx.u_cctx.u_chan/_12187_
    set_port_budget ctx_valid_o 860 30
    # data_i: latest data_i[22] from
    # u_deflate/u_lz_match/u_window/g_lane[0].u_lane/g_bank[0].u_ram.u_dec/_456_
    set_port_budget data_i 950 70
    # evt_o: earliest required evt_o[1] at u_deflate/u_lz_match/_11342_
    set_port_budget evt_o 310 30
    # hold_o: earliest required hold_o at u_deflate/u_lz_match/_07170_
    set_port_budget hold_o 1100 10
    # hold_set_i: latest hold_set_i from u_deflate/u_lz_match/_11345_
    set_port_budget hold_set_i 540 60
    # job_i: latest job_i[237] from u_deflate/gain104863
    set_port_budget job_i 200 60
    # job_room_o: earliest required job_room_o at u_deflate/u_lz_match/_11343_
    set_port_budget job_room_o 530 40
    # job_take_i: latest job_take_i from u_deflate/u_lz_match/_11344_
    set_port_budget job_take_i 430 50
    # res_o: earliest required res_o[0] at u_deflate/_10686_
    set_port_budget res_o 510 -10
    # res_ready_i: latest res_ready_i from u_deflate/_15867_
    set_port_budget res_ready_i 900 100
    # res_valid_o: earliest required res_valid_o at u_deflate/_15863_
    set_port_budget res_valid_o 790 50
    # row_o: earliest required row_o[0] at u_deflate/u_lz_match/gain122559
    set_port_budget row_o 250 10
    # sel_ctl_i: latest sel_ctl_i[51] from u_deflate/u_lz_match/_06184_
    set_port_budget sel_ctl_i 120 40
    # sel_ecc_err_i: latest sel_ecc_err_i from u_deflate/u_lz_match/u_window/_2610_
    set_port_budget sel_ecc_err_i 120 40
    # sel_o: earliest required sel_o at u_deflate/u_lz_match/u_window/g_lane[0].u_lane/_6875_
    set_port_budget sel_o 390 40
    # uncorrectable_i: latest uncorrectable_i[3] from
    # u_deflate/u_lz_match/u_window/g_lane[0].u_lane/_7226_
    set_port_budget uncorrectable_i 910 70
  }
  abz_cmd_load {
    # busy_o: earliest required busy_o[7] at u_cmd.g_queue[7].g_present.u_queue/_2196_
    set_port_budget busy_o 980 40
    # comp_slot_o: earliest required comp_slot_o[250] at u_cmd.u_dispatch/_13085_
    set_port_budget comp_slot_o 230 0
    # decomp_slot_o: earliest required decomp_slot_o[252] at u_cmd.u_dispatch/_13055_
    set_port_budget decomp_slot_o 230 0
    # dispatch_ok_i: latest dispatch_ok_i[5] from u_cmd.g_queue[5].g_present.u_queue/_3347_
    set_port_budget dispatch_ok_i 300 50
    # failed_o: earliest required failed_o[4] at u_cmd.u_dispatch/_12258_
    set_port_budget failed_o 1340 50
    # head_i: latest head_i[1831] from gain142225
    set_port_budget head_i 140 40
    # idle_o: earliest required idle_o at gain111105
    set_port_budget idle_o 1080 20
    # ready_o: earliest required ready_o[4] at u_cmd.u_dispatch/_11870_
    set_port_budget ready_o 1460 70
    # req_addr_o: earliest required req_addr_o[48] at u_cmd.u_fetch/_15039_
    set_port_budget req_addr_o 110 0
    # req_ready_i: latest req_ready_i from gain65703
    set_port_budget req_ready_i 470 130
    # req_valid_o: earliest required req_valid_o at u_cmd.u_fetch/_12586_
    set_port_budget req_valid_o 360 10
    # state_i: latest state_i[135] from u_cmd.u_fetch/_24958_
    set_port_budget state_i 180 50
    # state_valid_i: latest state_valid_i from u_cmd.u_fetch/_24348_
    set_port_budget state_valid_i 330 50
    # Combinational paths, each with its delay in synthesis and the time its budgets leave:
    # head_i to failed_o 220 of 1520 ps, head_i to ready_o 170 of 1400 ps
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
