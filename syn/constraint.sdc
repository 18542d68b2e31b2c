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
# abz_cmd_fetch: make pnr-latency LATENCY_STAGE=6_final at 07526ec
dict set insertion_delay abz_cmd_fetch {222 131}
# abz_cmd_queue: make pnr-latency LATENCY_STAGE=6_final at ef8e3c7
dict set insertion_delay abz_cmd_queue {126 66}
# abz_enc_ctrl: make pnr-latency LATENCY_STAGE=6_final at 3bdebdf
dict set insertion_delay abz_enc_ctrl {180 102}
# abz_enc_pack: make pnr-latency LATENCY_STAGE=6_final at a935023
dict set insertion_delay abz_enc_pack {224 131}
# abz_huff_hdr: make pnr-latency LATENCY_STAGE=6_final at 0ec472b
dict set insertion_delay abz_huff_hdr {128 72}
# abz_huff_pass: make pnr-latency LATENCY_STAGE=6_final at a935023
dict set insertion_delay abz_huff_pass {187 112}
# abz_inf_dtab: make pnr-latency at 2b4c847
dict set insertion_delay abz_inf_dtab {160 104}
# abz_inf_frame: make pnr-latency LATENCY_STAGE=6_final at ef8e3c7
dict set insertion_delay abz_inf_frame {118 54}
# abz_inf_save: make pnr-latency LATENCY_STAGE=6_final at ca5d940
dict set insertion_delay abz_inf_save {164 93}
# abz_inf_src: make pnr-latency LATENCY_STAGE=6_final at 7d2435f
dict set insertion_delay abz_inf_src {117 66}
# abz_integrity: make pnr-latency LATENCY_STAGE=6_final at d84e6a6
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
# abz_ram_1r1w at Width 19 Depth 512: make pnr-latency LATENCY_STAGE=6_final at d84e6a6
dict set insertion_delay {abz_ram_1r1w Width 19 Depth 512} {116 72}
# abz_ram_1r1w at Width 64 Depth 128: make pnr-latency LATENCY_STAGE=6_final at daf7eb4
dict set insertion_delay {abz_ram_1r1w Width 64 Depth 128} {98 56}
# abz_rr_arb at N 8: make pnr-latency LATENCY_STAGE=6_final at f2c969c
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
# netlist of the whole-engine run at ef8e3c7 (make synth-budgets). An input delay is the latest
# arrival at WC and the earliest at BC where the group is driven outside the block. An output
# delay leaves the earliest setup required time at WC and the latest hold required time of either
# corner. Each is rounded to 10 ps against the block. A port not named keeps the default budget.
# The sections are copied as make synth-budgets prints them in budgets.log, with their
# combinational paths timed by syn/budget_ports.tcl. A section is keyed by the module and the
# parameters that its instances set to other than their defaults, as PNR_PARAMS gives them, and
# holds the worst figure of every instance that BUDGET_BLOCKS in syn/Makefile.synth names for
# that key. A block laid out at other parameters takes the section of its module.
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

set budget_sections [dict create]
dict set budget_sections abz_enc_pack {
  # beat_o: earliest required beat_o[10] at u_verify/gain130671
  set_port_budget beat_o 1150 20
  # beat_ready_i: latest beat_ready_i from u_verify/_7342_
  set_port_budget beat_ready_i 1040 70
  # beat_valid_o: earliest required beat_valid_o at u_verify/_7341_
  set_port_budget beat_valid_o 880 60
  # done_count_o: earliest required done_count_o[2] at u_deflate/u_enc/_21810_
  set_port_budget done_count_o 1220 60
  # done_o: earliest required done_o[262] at u_verify/gain69885
  set_port_budget done_o 920 -10
  # done_ready_i: latest done_ready_i from u_deflate/_15865_
  set_port_budget done_ready_i 860 80
  # done_valid_o: earliest required done_valid_o at u_deflate/_15864_
  set_port_budget done_valid_o 740 30
  # flush_i: latest flush_i[169] from u_deflate/u_enc/_14380_
  set_port_budget flush_i 430 70
  # flush_ready_o: earliest required flush_ready_o at u_deflate/u_enc/gain76314
  set_port_budget flush_ready_o 330 -10
  # in_i: latest in_i[4] from u_deflate/u_enc/gain141805
  set_port_budget in_i 140 40
  # in_valid_i: latest in_valid_i from u_deflate/u_enc/u_pipe/_66406_
  set_port_budget in_valid_i 120 40
  # out_count_o: earliest required out_count_o[3] at u_deflate/u_enc/_21825_
  set_port_budget out_count_o 1350 70
  # flush_valid_i meets only engine ports or constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # in_i to flush_ready_o 238 of 2530 ps, in_valid_i to flush_ready_o 195 of 2550 ps
}
dict set budget_sections abz_enc_ctrl {
  # bank_info_i: latest bank_info_i[204] from u_deflate/u_enc/bank_info_q[204]$_DFFE_PP_
  set_port_budget bank_info_i 110 40
  # cb_full_i: latest cb_full_i[0] from u_deflate/u_enc/_13822_
  set_port_budget cb_full_i 160 50
  # dict_i: latest dict_i[13] from u_deflate/u_dict_fifo/_09357_
  set_port_budget dict_i 550 70
  # dict_ready_o: earliest required dict_ready_o at u_deflate/gain54983
  set_port_budget dict_ready_o 1020 20
  # dict_valid_i: latest dict_valid_i from u_deflate/u_dict_fifo/_09725_
  set_port_budget dict_valid_i 220 60
  # eob_code_i: latest eob_code_i[32] from u_deflate/u_enc/_12906_
  set_port_budget eob_code_i 120 40
  # flush_o: earliest required flush_o[161] at u_deflate/u_enc/_20601_
  set_port_budget flush_o 90 10
  # flush_push_o: earliest required flush_push_o at u_deflate/u_enc/_14267_
  set_port_budget flush_push_o 390 10
  # flush_room_i: latest flush_room_i from u_deflate/u_enc/_21818_
  set_port_budget flush_room_i 340 60
  # hdr_rd_addr_o: earliest required hdr_rd_addr_o[2] at u_deflate/u_enc/gain130948
  set_port_budget hdr_rd_addr_o 100 -40
  # hdr_rd_en_o: earliest required hdr_rd_en_o at u_deflate/u_enc/gain17096
  set_port_budget hdr_rd_en_o 140 -40
  # issue_o: earliest required issue_o at u_deflate/u_enc/gain17093
  set_port_budget issue_o 270 0
  # issue_ok_i: latest issue_ok_i from u_deflate/u_enc/_21837_
  set_port_budget issue_ok_i 350 80
  # item_o: earliest required item_o[57] at u_deflate/u_enc/u_pipe/_37536_
  set_port_budget item_o 710 0
  # item_valid_o: earliest required item_valid_o at u_deflate/u_enc/u_pipe/_33211_
  set_port_budget item_valid_o 340 -20
  # match_free_ptr_o: earliest required match_free_ptr_o[0] at
  # u_deflate/u_tok_buf/match_free_q[0]$_DFF_PN0_
  set_port_budget match_free_ptr_o 50 -20
  # match_rd_addr_o: earliest required match_rd_addr_o[8] at
  # u_deflate/u_tok_buf/u_match_ring.u_ram/_38042_
  set_port_budget match_rd_addr_o 380 -10
  # match_rd_data_i: latest match_rd_data_i[137] from u_deflate/u_tok_buf/u_match_ring.u_dec/_1254_
  set_port_budget match_rd_data_i 1240 80
  # match_rd_en_o: earliest required match_rd_en_o at u_deflate/u_tok_buf/u_match_ring.u_ram/_38032_
  set_port_budget match_rd_en_o 360 -20
  # match_rd_uncorr_i: latest match_rd_uncorr_i from u_deflate/u_tok_buf/_6714_
  set_port_budget match_rd_uncorr_i 1190 50
  # raw_free_ptr_o: earliest required raw_free_ptr_o[4] at
  # u_deflate/u_tok_buf/raw_free_q[4]$_DFF_PN0_
  set_port_budget raw_free_ptr_o 50 -20
  # raw_rd_addr_o: earliest required raw_rd_addr_o[10] at
  # u_deflate/u_tok_buf/u_raw_ring.u_ram/_31402_
  set_port_budget raw_rd_addr_o 370 -20
  # raw_rd_en_o: earliest required raw_rd_en_o at u_deflate/u_tok_buf/u_raw_ring.u_ram/_31403_
  set_port_budget raw_rd_en_o 290 -20
  # release_bank_o: earliest required release_bank_o at u_deflate/u_enc/gain94984
  set_port_budget release_bank_o 170 -10
  # release_valid_o: earliest required release_valid_o at u_deflate/u_enc/gain104148
  set_port_budget release_valid_o 220 0
  # sum_i: latest sum_i[94] from u_deflate/_09287_
  set_port_budget sum_i 470 80
  # sum_ready_o: earliest required sum_ready_o at u_deflate/_08052_
  set_port_budget sum_ready_o 170 10
  # sum_valid_i: latest sum_valid_i from u_deflate/_08250_
  set_port_budget sum_valid_i 220 60
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # dict_i to flush_o 825 of 2360 ps, dict_valid_i to dict_ready_o 80 of 1760 ps, dict_valid_i to
  # flush_push_o 105 of 2390 ps, dict_valid_i to hdr_rd_en_o 305 of 2640 ps, dict_valid_i to issue_o
  # 337 of 2510 ps, dict_valid_i to sum_ready_o 105 of 2610 ps, flush_room_i to dict_ready_o 82 of
  # 1640 ps, flush_room_i to flush_push_o 107 of 2270 ps, flush_room_i to hdr_rd_en_o 307 of 2520
  # ps, flush_room_i to issue_o 339 of 2390 ps, flush_room_i to sum_ready_o 107 of 2490 ps,
  # issue_ok_i to dict_ready_o 119 of 1630 ps, issue_ok_i to flush_push_o 144 of 2260 ps, issue_ok_i
  # to hdr_rd_en_o 344 of 2510 ps, issue_ok_i to issue_o 376 of 2380 ps, issue_ok_i to raw_rd_en_o
  # 362 of 2360 ps, issue_ok_i to sum_ready_o 144 of 2480 ps, sum_i to flush_o 828 of 2440 ps,
  # sum_valid_i to dict_ready_o 81 of 1760 ps, sum_valid_i to flush_push_o 107 of 2390 ps,
  # sum_valid_i to hdr_rd_en_o 306 of 2640 ps, sum_valid_i to issue_o 338 of 2510 ps, sum_valid_i to
  # sum_ready_o 107 of 2610 ps
}
dict set budget_sections abz_enc_pipe {
  # dist_i: latest dist_i[975] from u_deflate/u_enc/_11522_
  set_port_budget dist_i 120 40
  # hdr_rd_data_i: latest hdr_rd_data_i[62] from u_deflate/u_enc/g_hdr[0].u_hdr_words/_158_
  set_port_budget hdr_rd_data_i 260 60
  # item_i: latest item_i[187] from u_deflate/u_enc/u_ctrl/_7963_
  set_port_budget item_i 170 40
  # item_valid_i: latest item_valid_i from u_deflate/u_enc/u_ctrl/_3976_
  set_port_budget item_valid_i 120 40
  # lane_rd_addr_o: earliest required lane_rd_addr_o[70] at u_deflate/u_enc/gain141634
  set_port_budget lane_rd_addr_o 190 -30
  # lane_rd_data_i: latest lane_rd_data_i[93] from u_deflate/u_enc/g_lane[4].u_lit_table/_317_
  set_port_budget lane_rd_data_i 350 60
  # lane_rd_en_o: earliest required lane_rd_en_o[7] at u_deflate/u_enc/g_lane[7].u_lit_table/_378_
  set_port_budget lane_rd_en_o 170 -20
  # ll_hi_i: latest ll_hi_i[484] from u_deflate/u_enc/_12987_
  set_port_budget ll_hi_i 120 40
  # pack_o: earliest required pack_o[272] at u_deflate/u_enc/gain141807
  set_port_budget pack_o 1050 10
  # pack_valid_o: earliest required pack_valid_o at u_deflate/u_enc/u_pack/_07012_
  set_port_budget pack_valid_o 760 10
  # raw_rd_data_i: latest raw_rd_data_i[246] from u_deflate/u_tok_buf/u_raw_ring.u_dec/_1541_
  set_port_budget raw_rd_data_i 1120 90
  # raw_rd_uncorr_i: latest raw_rd_uncorr_i from u_deflate/u_tok_buf/_6721_
  set_port_budget raw_rd_uncorr_i 1070 60
}
dict set budget_sections {abz_ram_1r1w Width 64 Depth 128} {
  # rd_addr_i: latest rd_addr_i[6] from u_deflate/u_enc/gain85505
  set_port_budget rd_addr_i 420 60
  # rd_data_o: earliest required rd_data_o[47] at u_deflate/u_enc/u_pipe/_35606_
  set_port_budget rd_data_o 90 10
  # rd_en_i: latest rd_en_i from u_deflate/u_enc/gain17095
  set_port_budget rd_en_i 1080 90
  # wr_addr_i: latest wr_addr_i[0] from u_deflate/u_enc/gain65215
  set_port_budget wr_addr_i 570 100
  # wr_data_i: latest wr_data_i[18] from u_deflate/u_enc/gain65195
  set_port_budget wr_data_i 580 70
  # wr_en_i: latest wr_en_i from u_deflate/u_enc/_21805_
  set_port_budget wr_en_i 540 80
}
dict set budget_sections {abz_ram_1r1w Width 19 Depth 512} {
  # rd_addr_i: latest rd_addr_i[8] from u_deflate/u_enc/u_pipe/_66412_
  set_port_budget rd_addr_i 170 50
  # rd_data_o: earliest required rd_data_o[16] at u_deflate/u_enc/u_pipe/_48597_
  set_port_budget rd_data_o 370 20
  # rd_en_i: latest rd_en_i from u_deflate/u_enc/u_pipe/_64666_
  set_port_budget rd_en_i 310 50
  # wr_addr_i: latest wr_addr_i[1] from u_deflate/u_enc/gain65232
  set_port_budget wr_addr_i 570 80
  # wr_data_i: latest wr_data_i[18] from u_deflate/u_enc/gain65212
  set_port_budget wr_data_i 580 90
  # wr_en_i: latest wr_en_i from u_deflate/u_enc/gain60382
  set_port_budget wr_en_i 600 100
}
dict set budget_sections abz_inf_copy {
  # chunk_o: earliest required chunk_o[172] at u_inflate/gain132162
  set_port_budget chunk_o 960 0
  # chunk_ready_i: latest chunk_ready_i from u_inflate/_23609_
  set_port_budget chunk_ready_i 560 60
  # chunk_valid_o: earliest required chunk_valid_o at u_inflate/_11969_
  set_port_budget chunk_valid_o 860 30
  # ctx_addr_i: latest ctx_addr_i[63] from u_inflate/_12449_
  set_port_budget ctx_addr_i 830 70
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
  # dict_i: latest dict_i[8] from gain134596
  set_port_budget dict_i 140 40
  # dict_ready_o: earliest required dict_ready_o at u_dma_rd/g_dsrc.u_ddict/_6309_
  set_port_budget dict_ready_o 750 10
  # dict_valid_i: latest dict_valid_i from u_dma_rd/g_dsrc.u_ddict/_7281_
  set_port_budget dict_valid_i 190 50
  # drained_i: latest drained_i from u_inflate/gain132357
  set_port_budget drained_i 130 50
  # hist_ecc_evt_o: earliest required hist_ecc_evt_o[0] at u_integrity/_1710_
  set_port_budget hist_ecc_evt_o 250 0
  # hist_ecc_inj_i: latest hist_ecc_inj_i[0] from u_integrity/_1857_
  set_port_budget hist_ecc_inj_i 110 40
  # tok_i: latest tok_i[72] from u_inflate/u_dec/u_tok_fifo/_4021_
  set_port_budget tok_i 440 60
  # tok_ready_o: earliest required tok_ready_o at u_inflate/u_dec/u_tok_fifo/_4894_
  set_port_budget tok_ready_o 260 30
  # tok_valid_i: latest tok_valid_i from u_inflate/u_dec/u_tok_fifo/_7088_
  set_port_budget tok_valid_i 230 80
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # dict_i to dict_ready_o 355 of 2110 ps, dict_valid_i to dict_ready_o 66 of 2060 ps, tok_i to
  # dict_ready_o 238 of 1810 ps, tok_i to tok_ready_o 519 of 2300 ps, tok_valid_i to dict_ready_o
  # 116 of 2020 ps
}
dict set budget_sections abz_inf_save {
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
dict set budget_sections abz_inf_src {
  # avail_o: earliest required avail_o[0] at u_inflate/u_dec/_13783_
  set_port_budget avail_o 470 50
  # bytes_o: earliest required bytes_o[63] at u_inflate/u_dec/_10414_
  set_port_budget bytes_o 900 90
  # err_o: earliest required err_o[7] at u_inflate/u_dec/_14690_
  set_port_budget err_o 370 0
  # exhausted_o: earliest required exhausted_o at u_inflate/u_dec/_08965_
  set_port_budget exhausted_o 1000 20
  # src_i: latest src_i[179] from u_verify/_3532_
  set_port_budget src_i 480 60
  # src_ready_o: earliest required src_ready_o at u_verify/_7361_
  set_port_budget src_ready_o 980 10
  # src_valid_i: latest src_valid_i from u_verify/_7357_
  set_port_budget src_valid_i 280 60
  # start_i: latest start_i from u_inflate/u_dec/gain13936
  set_port_budget start_i 1020 170
  # take_i: latest take_i from u_inflate/u_dec/_16620_
  set_port_budget take_i 390 80
  # total_o: earliest required total_o[1] at u_inflate/u_dec/_14083_
  set_port_budget total_o 200 40
}
dict set budget_sections abz_inf_frame {
  # abort_i: latest abort_i from u_inflate/u_dec/_16462_
  set_port_budget abort_i 930 100
  # bits_i: latest bits_i[14] from u_inflate/u_dec/gain106150
  set_port_budget bits_i 290 50
  # consume_o: earliest required consume_o[4] at u_inflate/u_dec/_09603_
  set_port_budget consume_o 710 40
  # dict_i: latest dict_i from u_inflate/u_dec/_08410_
  set_port_budget dict_i 110 40
  # dictid_o: earliest required dictid_o[0] at u_inflate/u_dec/_15969_
  set_port_budget dictid_o 230 30
  # done_o: earliest required done_o at u_inflate/u_dec/_09417_
  set_port_budget done_o 510 30
  # err_o: earliest required err_o[0] at u_inflate/u_dec/_08836_
  set_port_budget err_o 660 30
  # fdict_o: earliest required fdict_o at u_inflate/u_dec/_15528_
  set_port_budget fdict_o 230 50
  # framing_i: latest framing_i[0] from u_inflate/u_dec/_14668_
  set_port_budget framing_i 720 80
  # nbits_i: latest nbits_i[4] from u_inflate/u_dec/gain87757
  set_port_budget nbits_i 340 90
  # start_i: latest start_i from u_inflate/u_dec/gain13936
  set_port_budget start_i 1020 170
  # wait_o: earliest required wait_o at u_inflate/u_dec/_09406_
  set_port_budget wait_o 330 20
  # busy_o meets only engine ports or constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # bits_i to done_o 521 of 2200 ps, bits_i to err_o 564 of 2050 ps, nbits_i to consume_o 461 of
  # 1950 ps, nbits_i to err_o 331 of 2000 ps, nbits_i to wait_o 468 of 2330 ps
}
dict set budget_sections abz_inf_hdr {
  # abort_i: latest abort_i from u_inflate/u_dec/_16464_
  set_port_budget abort_i 1310 70
  # bits_i: latest bits_i[14] from u_inflate/u_dec/gain106150
  set_port_budget bits_i 290 40
  # clear_o: earliest required clear_o at u_inflate/u_dec/gain46681
  set_port_budget clear_o 380 20
  # consume_o: earliest required consume_o[0] at u_inflate/u_dec/_09437_
  set_port_budget consume_o 840 40
  # d_cnt_o: earliest required d_cnt_o[10] at u_inflate/u_dec/u_dtab/_19256_
  set_port_budget d_cnt_o 870 50
  # d_len_o: earliest required d_len_o[40] at u_inflate/u_dec/u_dtab/_18791_
  set_port_budget d_len_o 770 100
  # done_o: earliest required done_o at u_inflate/u_dec/_09423_
  set_port_budget done_o 550 30
  # err_o: earliest required err_o[0] at u_inflate/u_dec/_08846_
  set_port_budget err_o 720 30
  # exhausted_i: latest exhausted_i from u_inflate/u_dec/u_src/_6857_
  set_port_budget exhausted_i 420 70
  # fixed_i: latest fixed_i from u_inflate/u_dec/_08586_
  set_port_budget fixed_i 410 50
  # ll_cnt_o: earliest required ll_cnt_o[46] at u_inflate/u_dec/u_tab/_108133_
  set_port_budget ll_cnt_o 1760 60
  # ll_known_o: earliest required ll_known_o at u_inflate/u_dec/_16099_
  set_port_budget ll_known_o 1940 20
  # ll_len_o: earliest required ll_len_o[1025] at u_inflate/u_dec/_08855_
  set_port_budget ll_len_o 600 40
  # nbits_i: latest nbits_i[4] from u_inflate/u_dec/gain87757
  set_port_budget nbits_i 340 70
  # nlen_o: earliest required nlen_o[8] at u_inflate/u_dec/_16614_
  set_port_budget nlen_o 130 10
  # stall_o: earliest required stall_o at u_inflate/u_dec/_16463_
  set_port_budget stall_o 300 30
  # start_i: latest start_i from u_inflate/u_dec/_16617_
  set_port_budget start_i 410 70
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # bits_i to err_o 179 of 1990 ps, nbits_i to clear_o 315 of 2280 ps, nbits_i to consume_o 505 of
  # 1820 ps, nbits_i to err_o 325 of 1940 ps, nbits_i to stall_o 618 of 2360 ps
}
dict set budget_sections abz_inf_cl {
  # bits_i: latest bits_i[47] from u_inflate/u_dec/u_hdr/_5006_
  set_port_budget bits_i 680 90
  # build_i: latest build_i from u_inflate/u_dec/u_hdr/_4377_
  set_port_budget build_i 110 40
  # count_o: earliest required count_o[31] at u_inflate/u_dec/u_hdr/pend_count_q[31]$_DFF_PN0_
  set_port_budget count_o 40 -20
  # end_o: earliest required end_o[10] at u_inflate/u_dec/u_hdr/pend_end_q[10]$_DFF_PN0_
  set_port_budget end_o 40 -20
  # err_o: earliest required err_o[2] at u_inflate/u_dec/u_hdr/_3968_
  set_port_budget err_o 1040 40
  # lens_i: latest lens_i[16] from u_inflate/u_dec/u_hdr/_3060_
  set_port_budget lens_i 130 40
  # sym_o: earliest required sym_o[4] at u_inflate/u_dec/u_hdr/pend_sym_q[4]$_DFF_PN0_
  set_port_budget sym_o 40 -20
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # bits_i to count_o 1792 of 2280 ps, bits_i to end_o 1772 of 2280 ps, bits_i to sym_o 1764 of 2280
  # ps
}
dict set budget_sections abz_inf_lens {
  # clear_i: latest clear_i from u_inflate/u_dec/gain46681
  set_port_budget clear_i 610 100
  # d_cnt_o: earliest required d_cnt_o[10] at u_inflate/u_dec/u_dtab/_19256_
  set_port_budget d_cnt_o 870 50
  # d_len_o: earliest required d_len_o[40] at u_inflate/u_dec/u_dtab/_18791_
  set_port_budget d_len_o 770 100
  # fixed_i: latest fixed_i from u_inflate/u_dec/_08586_
  set_port_budget fixed_i 410 50
  # ll_cnt_o: earliest required ll_cnt_o[46] at u_inflate/u_dec/u_tab/_108133_
  set_port_budget ll_cnt_o 1760 60
  # ll_len_o: earliest required ll_len_o[1025] at u_inflate/u_dec/_08855_
  set_port_budget ll_len_o 600 40
  # nlen_i: latest nlen_i[8] from u_inflate/u_dec/u_hdr/gain105727
  set_port_budget nlen_i 200 50
  # wr_count_i: latest wr_count_i[3] from u_inflate/u_dec/u_hdr/_4292_
  set_port_budget wr_count_i 120 40
  # wr_start_i: latest wr_start_i[17] from u_inflate/u_dec/u_hdr/_4315_
  set_port_budget wr_start_i 120 40
  # wr_valid_i: latest wr_valid_i[2] from u_inflate/u_dec/u_hdr/_4332_
  set_port_budget wr_valid_i 110 40
  # wr_value_i: latest wr_value_i[6] from u_inflate/u_dec/u_hdr/_4262_
  set_port_budget wr_value_i 120 40
}
dict set budget_sections abz_inf_tab {
  # counts_i: latest counts_i[134] from u_inflate/u_dec/u_hdr/u_lens/_54787_
  set_port_budget counts_i 150 40
  # done_o: earliest required done_o at u_inflate/u_dec/_08852_
  set_port_budget done_o 570 40
  # err_o: earliest required err_o[3] at u_inflate/u_dec/_08854_
  set_port_budget err_o 560 40
  # lens_i: latest lens_i[1147] from u_inflate/u_dec/u_hdr/u_lens/_54932_
  set_port_budget lens_i 150 40
  # nsyms_i: latest nsyms_i[8] from u_inflate/u_dec/_16615_
  set_port_budget nsyms_i 260 60
  # par_inj_i: latest par_inj_i from _24_
  set_port_budget par_inj_i 130 50
  # rd_addr_i: latest rd_addr_i[6] from u_inflate/u_dec/gain96
  set_port_budget rd_addr_i 2230 70
  # rd_en_i: latest rd_en_i from u_inflate/u_dec/_16612_
  set_port_budget rd_en_i 330 80
  # rd_entry_o: earliest required rd_entry_o[12] at u_inflate/u_dec/_08996_
  set_port_budget rd_entry_o 1170 10
  # rd_par_err_o: earliest required rd_par_err_o at u_inflate/u_dec/_09461_
  set_port_budget rd_par_err_o 630 30
  # start_i: latest start_i from u_inflate/u_dec/_16101_
  set_port_budget start_i 560 70
}
dict set budget_sections abz_inf_dtab {
  # counts_i: latest counts_i[88] from u_inflate/u_dec/u_hdr/u_lens/_33762_
  set_port_budget counts_i 140 40
  # done_o: earliest required done_o at u_inflate/u_dec/_08852_
  set_port_budget done_o 560 80
  # err_o: earliest required err_o[1] at u_inflate/u_dec/_08857_
  set_port_budget err_o 620 50
  # len_o: earliest required len_o[36] at u_inflate/u_dec/_16289_
  set_port_budget len_o 550 60
  # lens_i: latest lens_i[126] from u_inflate/u_dec/u_hdr/u_lens/_54927_
  set_port_budget lens_i 150 40
  # ok_o: earliest required ok_o[17] at u_inflate/u_dec/_09046_
  set_port_budget ok_o 710 90
  # rank_o: earliest required rank_o[21] at u_inflate/u_dec/gain25101
  set_port_budget rank_o 1400 40
  # start_i: latest start_i from u_inflate/u_dec/_16616_
  set_port_budget start_i 1360 50
  # step_o: earliest required step_o[112] at u_inflate/u_dec/_09329_
  set_port_budget step_o 1030 60
  # value_bits_i: latest value_bits_i[10] from u_inflate/u_dec/_14346_
  set_port_budget value_bits_i 550 70
  # value_o: earliest required value_o[14] at u_inflate/u_dec/_13985_
  set_port_budget value_o 160 40
  # value_rank_i: latest value_rank_i[4] from u_inflate/u_dec/_08405_
  set_port_budget value_rank_i 120 40
  # window_i: latest window_i[14] from u_inflate/u_dec/gain106150
  set_port_budget window_i 290 50
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # value_rank_i to value_o 727 of 2720 ps, window_i to len_o 572 of 2160 ps, window_i to ok_o 1207
  # of 2000 ps, window_i to rank_o 712 of 1310 ps, window_i to step_o 1190 of 1680 ps
}
dict set budget_sections abz_lz_unpack {
  # dict_sum_fail_o: earliest required dict_sum_fail_o at u_deflate/_15860_
  set_port_budget dict_sum_fail_o 250 50
  # dict_sum_o: earliest required dict_sum_o[15] at u_deflate/gain29299
  set_port_budget dict_sum_o 520 10
  # dict_sum_used_o: earliest required dict_sum_used_o at u_deflate/_15235_
  set_port_budget dict_sum_used_o 550 20
  # dict_sum_valid_o: earliest required dict_sum_valid_o at u_deflate/u_dict_fifo/_09709_
  set_port_budget dict_sum_valid_o 400 10
  # grp_o: earliest required grp_o[23] at u_deflate/u_lz_match/gain92020
  set_port_budget grp_o 410 0
  # grp_ready_i: latest grp_ready_i from u_deflate/u_lz_match/_11346_
  set_port_budget grp_ready_i 420 60
  # grp_valid_o: earliest required grp_valid_o at u_deflate/u_lz_match/_07169_
  set_port_budget grp_valid_o 1130 20
  # job_i: latest job_i[354] from u_verify/_8276_
  set_port_budget job_i 210 60
  # job_ready_o: earliest required job_ready_o at u_deflate/u_lz_match/_11343_
  set_port_budget job_ready_o 540 50
  # job_valid_i: latest job_valid_i from u_deflate/u_lz_match/_11341_
  set_port_budget job_valid_i 410 80
  # src_i: latest src_i[8] from gain133047
  set_port_budget src_i 140 40
  # src_ready_o: earliest required src_ready_o at u_dma_rd/u_csrc.u_data/_4281_
  set_port_budget src_ready_o 920 30
  # src_valid_i: latest src_valid_i from u_dma_rd/u_csrc.u_data/_4314_
  set_port_budget src_valid_i 190 50
}
dict set budget_sections abz_lz_hash {
  # adv_i: latest adv_i from u_deflate/u_lz_match/_07824_
  set_port_budget adv_i 640 160
  # bank_req_o: earliest required bank_req_o[262] at u_deflate/u_lz_match/u_table/_219281_
  set_port_budget bank_req_o 300 -20
  # hash_ctl_i: latest hash_ctl_i[116] from u_deflate/u_lz_match/_07010_
  set_port_budget hash_ctl_i 130 40
  # lane_req_o: earliest required lane_req_o[38] at u_deflate/u_lz_match/gain64255
  set_port_budget lane_req_o 770 0
  # next_ctl_i: latest next_ctl_i[53] from u_deflate/u_lz_match/_07075_
  set_port_budget next_ctl_i 120 40
}
dict set budget_sections abz_lz_table {
  # adv_i: latest adv_i from u_deflate/u_lz_match/_07824_
  set_port_budget adv_i 640 160
  # arb_ctl_i: latest arb_ctl_i[132] from u_deflate/u_lz_match/_05971_
  set_port_budget arb_ctl_i 110 40
  # bank_req_i: latest bank_req_i[334] from u_deflate/u_lz_match/u_hash/_20106_
  set_port_budget bank_req_i 1100 60
  # cand_ctl_i: latest cand_ctl_i[24] from u_deflate/u_lz_match/gain123589
  set_port_budget cand_ctl_i 210 40
  # cand_o: earliest required cand_o[139] at u_deflate/u_lz_match/u_window/_2965_
  set_port_budget cand_o 820 0
  # evt_o: earliest required evt_o[1] at u_integrity/_1198_
  set_port_budget evt_o 260 10
  # inj_i: latest inj_i[0] from u_integrity/_1851_
  set_port_budget inj_i 110 40
  # lane_req_i: latest lane_req_i[90] from u_deflate/u_lz_match/u_hash/_17561_
  set_port_budget lane_req_i 540 60
  # ram_ctl_i: latest ram_ctl_i[140] from u_deflate/u_lz_match/_05962_
  set_port_budget ram_ctl_i 120 40
}
dict set budget_sections abz_lz_window {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain35503
  set_port_budget adv_i 720 160
  # cand_i: latest cand_i[107] from u_deflate/u_lz_match/u_table/_226071_
  set_port_budget cand_i 150 40
  # cmp_ctl_i: latest cmp_ctl_i[110] from u_deflate/u_lz_match/gain129290
  set_port_budget cmp_ctl_i 220 40
  # cmp_cut_i: latest cmp_cut_i from u_deflate/u_lz_match/u_select/_3991_
  set_port_budget cmp_cut_i 390 80
  # cont_i: latest cont_i[40] from u_deflate/u_lz_match/u_select/_5381_
  set_port_budget cont_i 1200 50
  # cont_o: earliest required cont_o at u_deflate/u_lz_match/u_select/_3431_
  set_port_budget cont_o 1620 30
  # ecc_err_o: earliest required ecc_err_o at u_deflate/u_lz_match/u_select/_3423_
  set_port_budget ecc_err_o 1580 20
  # evt_o: earliest required evt_o[1] at u_deflate/u_lz_match/_11342_
  set_port_budget evt_o 310 20
  # inj_i: latest inj_i[1] from u_integrity/_1850_
  set_port_budget inj_i 110 40
  # len_o: earliest required len_o[39] at u_deflate/u_lz_match/u_select/_3430_
  set_port_budget len_o 1710 0
  # save_corrected_o: earliest required save_corrected_o[2] at u_deflate/u_lz_match/u_save/_24907_
  set_port_budget save_corrected_o 100 10
  # save_data_o: earliest required save_data_o[246] at u_deflate/u_lz_match/u_save/_23752_
  set_port_budget save_data_o 100 20
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # save_sel_i: latest save_sel_i from u_deflate/u_lz_match/u_save/_12691_
  set_port_budget save_sel_i 110 40
  # save_uncorrectable_o: earliest required save_uncorrectable_o[2] at
  # u_deflate/u_lz_match/u_save/_24904_
  set_port_budget save_uncorrectable_o 130 10
  # wrd_ctl_i: latest wrd_ctl_i[98] from u_deflate/u_lz_match/gain125215
  set_port_budget wrd_ctl_i 340 40
}
dict set budget_sections abz_lz_window_lane {
  # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain35501
  set_port_budget adv_i 760 170
  # compare_group_i: latest compare_group_i[55] from u_deflate/u_lz_match/gain129290
  set_port_budget compare_group_i 220 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5306_
  set_port_budget corrected_o 170 40
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain121206
  set_port_budget inject_i 240 50
  # limit_i: latest limit_i[2] from u_deflate/u_lz_match/u_window/_3610_
  set_port_budget limit_i 850 60
  # read_addr_i: latest read_addr_i[11] from u_deflate/u_lz_match/u_window/_3534_
  set_port_budget read_addr_i 1420 50
  # read_distance_i: latest read_distance_i[4] from u_deflate/u_lz_match/u_window/_4512_
  set_port_budget read_distance_i 1420 50
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_5300_
  set_port_budget read_row_next_i 1540 70
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5310_
  set_port_budget read_valid_i 1390 50
  # result_o: earliest required result_o[13] at u_deflate/u_lz_match/u_window/gain135143
  set_port_budget result_o 900 0
  # save_corrected_o: earliest required save_corrected_o[2] at u_deflate/u_lz_match/u_save/_24907_
  set_port_budget save_corrected_o 100 10
  # save_data_o: earliest required save_data_o[246] at u_deflate/u_lz_match/u_save/_23752_
  set_port_budget save_data_o 100 20
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # save_sel_i: latest save_sel_i from u_deflate/u_lz_match/u_save/_12691_
  set_port_budget save_sel_i 110 40
  # save_uncorrectable_o: earliest required save_uncorrectable_o[2] at
  # u_deflate/u_lz_match/u_save/_24904_
  set_port_budget save_uncorrectable_o 130 10
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4452_
  set_port_budget uncorrectable_o 220 40
  # write_group_i: latest write_group_i[43] from u_deflate/u_lz_match/gain125215
  set_port_budget write_group_i 340 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain29296
  set_port_budget write_i 790 120
  # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/u_window/gain128398
  set_port_budget write_slot_i 190 40
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to result_o 552 of 1880 ps, limit_i to corrected_o 436 of 1980 ps, limit_i to
  # uncorrectable_o 435 of 1930 ps, write_group_i to result_o 575 of 1760 ps
}
dict set budget_sections {abz_lz_window_lane Lane 1} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain35501
  set_port_budget adv_i 760 160
  # compare_group_i: latest compare_group_i[55] from u_deflate/u_lz_match/gain129290
  set_port_budget compare_group_i 220 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5306_
  set_port_budget corrected_o 170 40
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain121206
  set_port_budget inject_i 240 50
  # limit_i: latest limit_i[3] from u_deflate/u_lz_match/u_window/_3649_
  set_port_budget limit_i 680 80
  # read_addr_i: latest read_addr_i[12] from u_deflate/u_lz_match/u_window/_3428_
  set_port_budget read_addr_i 550 40
  # read_distance_i: latest read_distance_i[3] from u_deflate/u_lz_match/u_table/_122546_
  set_port_budget read_distance_i 120 40
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_3476_
  set_port_budget read_row_next_i 630 80
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5302_
  set_port_budget read_valid_i 210 50
  # result_o: earliest required result_o[9] at u_deflate/u_lz_match/u_window/gain135139
  set_port_budget result_o 810 0
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4452_
  set_port_budget uncorrectable_o 220 40
  # write_group_i: latest write_group_i[43] from u_deflate/u_lz_match/u_window/gain125216
  set_port_budget write_group_i 340 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain29296
  set_port_budget write_i 790 120
  # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/u_window/gain128400
  set_port_budget write_slot_i 190 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to result_o 653 of 1970 ps, limit_i to corrected_o 447 of 2150 ps, limit_i to
  # uncorrectable_o 446 of 2100 ps, write_group_i to result_o 661 of 1850 ps
}
dict set budget_sections {abz_lz_window_lane Lane 2} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain35501
  set_port_budget adv_i 760 160
  # compare_group_i: latest compare_group_i[55] from u_deflate/u_lz_match/gain129290
  set_port_budget compare_group_i 220 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5306_
  set_port_budget corrected_o 160 40
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain121206
  set_port_budget inject_i 240 50
  # limit_i: latest limit_i[4] from u_deflate/u_lz_match/u_window/_5417_
  set_port_budget limit_i 670 70
  # read_addr_i: latest read_addr_i[13] from u_deflate/u_lz_match/u_window/_3326_
  set_port_budget read_addr_i 580 40
  # read_distance_i: latest read_distance_i[12] from u_deflate/u_lz_match/u_table/_122529_
  set_port_budget read_distance_i 120 40
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_3337_
  set_port_budget read_row_next_i 640 80
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5311_
  set_port_budget read_valid_i 210 50
  # result_o: earliest required result_o[20] at u_deflate/u_lz_match/u_window/_4219_
  set_port_budget result_o 130 0
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4452_
  set_port_budget uncorrectable_o 210 40
  # write_group_i: latest write_group_i[43] from u_deflate/u_lz_match/u_window/gain125216
  set_port_budget write_group_i 340 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain29296
  set_port_budget write_i 790 120
  # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/u_window/gain128402
  set_port_budget write_slot_i 190 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to result_o 567 of 2650 ps, limit_i to corrected_o 336 of 2170 ps, limit_i to
  # uncorrectable_o 338 of 2120 ps, write_group_i to result_o 635 of 2530 ps
}
dict set budget_sections {abz_lz_window_lane Lane 3} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain35501
  set_port_budget adv_i 760 170
  # compare_group_i: latest compare_group_i[55] from u_deflate/u_lz_match/gain129290
  set_port_budget compare_group_i 220 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5306_
  set_port_budget corrected_o 170 40
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain121206
  set_port_budget inject_i 240 50
  # limit_i: latest limit_i[4] from u_deflate/u_lz_match/u_window/_5414_
  set_port_budget limit_i 780 90
  # read_addr_i: latest read_addr_i[13] from u_deflate/u_lz_match/u_window/_3232_
  set_port_budget read_addr_i 610 40
  # read_distance_i: latest read_distance_i[3] from u_deflate/u_lz_match/u_table/_122494_
  set_port_budget read_distance_i 120 40
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_3246_
  set_port_budget read_row_next_i 670 70
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5312_
  set_port_budget read_valid_i 210 50
  # result_o: earliest required result_o[0] at u_deflate/u_lz_match/u_window/_4167_
  set_port_budget result_o 130 0
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4452_
  set_port_budget uncorrectable_o 220 40
  # write_group_i: latest write_group_i[43] from u_deflate/u_lz_match/u_window/gain125217
  set_port_budget write_group_i 340 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain29296
  set_port_budget write_i 790 120
  # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/u_window/gain128404
  set_port_budget write_slot_i 190 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to result_o 587 of 2650 ps, limit_i to corrected_o 439 of 2050 ps, limit_i to
  # uncorrectable_o 438 of 2000 ps, write_group_i to result_o 615 of 2530 ps
}
dict set budget_sections {abz_lz_window_lane Lane 4} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain35502
  set_port_budget adv_i 760 160
  # compare_group_i: latest compare_group_i[55] from u_deflate/u_lz_match/gain129290
  set_port_budget compare_group_i 220 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5307_
  set_port_budget corrected_o 110 30
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain121207
  set_port_budget inject_i 210 50
  # limit_i: latest limit_i[4] from u_deflate/u_lz_match/u_window/gain29295
  set_port_budget limit_i 830 80
  # read_addr_i: latest read_addr_i[13] from u_deflate/u_lz_match/u_window/_2992_
  set_port_budget read_addr_i 620 40
  # read_distance_i: latest read_distance_i[4] from u_deflate/u_lz_match/u_table/_122469_
  set_port_budget read_distance_i 120 40
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_3029_
  set_port_budget read_row_next_i 670 70
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5313_
  set_port_budget read_valid_i 210 50
  # result_o: earliest required result_o[11] at u_deflate/u_lz_match/u_window/_4048_
  set_port_budget result_o 130 0
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4453_
  set_port_budget uncorrectable_o 160 30
  # write_group_i: latest write_group_i[43] from u_deflate/u_lz_match/u_window/gain125219
  set_port_budget write_group_i 340 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain29296
  set_port_budget write_i 790 100
  # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/u_window/gain128404
  set_port_budget write_slot_i 190 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to result_o 549 of 2650 ps, limit_i to corrected_o 442 of 2060 ps, limit_i to
  # uncorrectable_o 442 of 2010 ps, write_group_i to result_o 594 of 2530 ps
}
dict set budget_sections {abz_lz_window_lane Lane 5} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain35502
  set_port_budget adv_i 760 170
  # compare_group_i: latest compare_group_i[55] from u_deflate/u_lz_match/gain129290
  set_port_budget compare_group_i 220 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5307_
  set_port_budget corrected_o 110 30
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain121206
  set_port_budget inject_i 240 50
  # limit_i: latest limit_i[1] from u_deflate/u_lz_match/u_window/_3684_
  set_port_budget limit_i 710 60
  # read_addr_i: latest read_addr_i[13] from u_deflate/u_lz_match/u_window/_3081_
  set_port_budget read_addr_i 590 40
  # read_distance_i: latest read_distance_i[11] from u_deflate/u_lz_match/u_table/_122450_
  set_port_budget read_distance_i 120 40
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_3410_
  set_port_budget read_row_next_i 670 80
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5314_
  set_port_budget read_valid_i 210 50
  # result_o: earliest required result_o[18] at u_deflate/u_lz_match/u_window/_3936_
  set_port_budget result_o 130 0
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4453_
  set_port_budget uncorrectable_o 160 30
  # write_group_i: latest write_group_i[43] from u_deflate/u_lz_match/u_window/gain125219
  set_port_budget write_group_i 340 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain29297
  set_port_budget write_i 750 100
  # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/u_window/gain128407
  set_port_budget write_slot_i 190 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to result_o 584 of 2650 ps, limit_i to corrected_o 349 of 2180 ps, limit_i to
  # uncorrectable_o 348 of 2130 ps, write_group_i to result_o 586 of 2530 ps
}
dict set budget_sections {abz_lz_window_lane Lane 6} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain35502
  set_port_budget adv_i 760 160
  # compare_group_i: latest compare_group_i[55] from u_deflate/u_lz_match/gain129290
  set_port_budget compare_group_i 220 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5307_
  set_port_budget corrected_o 100 20
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain121207
  set_port_budget inject_i 210 50
  # limit_i: latest limit_i[4] from u_deflate/u_lz_match/u_window/_5410_
  set_port_budget limit_i 860 80
  # read_addr_i: latest read_addr_i[13] from u_deflate/u_lz_match/u_window/_5251_
  set_port_budget read_addr_i 590 40
  # read_distance_i: latest read_distance_i[10] from u_deflate/u_lz_match/u_table/_122423_
  set_port_budget read_distance_i 120 40
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_5270_
  set_port_budget read_row_next_i 660 80
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5315_
  set_port_budget read_valid_i 210 50
  # result_o: earliest required result_o[18] at u_deflate/u_lz_match/u_window/_3841_
  set_port_budget result_o 130 0
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4453_
  set_port_budget uncorrectable_o 150 20
  # write_group_i: latest write_group_i[43] from u_deflate/u_lz_match/u_window/gain125220
  set_port_budget write_group_i 340 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain29297
  set_port_budget write_i 750 100
  # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/u_window/gain128409
  set_port_budget write_slot_i 190 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to result_o 564 of 2650 ps, limit_i to corrected_o 371 of 2040 ps, limit_i to
  # uncorrectable_o 371 of 1990 ps, write_group_i to result_o 600 of 2530 ps
}
dict set budget_sections {abz_lz_window_lane Lane 7} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/u_window/gain35502
  set_port_budget adv_i 760 160
  # compare_group_i: latest compare_group_i[51] from u_deflate/u_lz_match/gain129299
  set_port_budget compare_group_i 210 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_5307_
  set_port_budget corrected_o 110 20
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain121207
  set_port_budget inject_i 210 50
  # limit_i: latest limit_i[4] from u_deflate/u_lz_match/u_window/_5409_
  set_port_budget limit_i 860 90
  # read_addr_i: latest read_addr_i[13] from u_deflate/u_lz_match/u_window/_3372_
  set_port_budget read_addr_i 610 40
  # read_distance_i: latest read_distance_i[14] from u_deflate/u_lz_match/u_table/_122299_
  set_port_budget read_distance_i 120 40
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_3394_
  set_port_budget read_row_next_i 670 70
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_5316_
  set_port_budget read_valid_i 210 50
  # result_o: earliest required result_o[0] at u_deflate/u_lz_match/u_window/_3787_
  set_port_budget result_o 130 0
  # save_row_i: latest save_row_i[2] from u_deflate/u_lz_match/gain122558
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_4453_
  set_port_budget uncorrectable_o 160 30
  # write_group_i: latest write_group_i[43] from u_deflate/u_lz_match/u_window/gain125221
  set_port_budget write_group_i 300 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain29297
  set_port_budget write_i 750 100
  # write_slot_i: latest write_slot_i[8] from u_deflate/u_lz_match/u_window/gain128409
  set_port_budget write_slot_i 190 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to result_o 496 of 2660 ps, limit_i to corrected_o 427 of 2030 ps, limit_i to
  # uncorrectable_o 430 of 1980 ps, write_group_i to result_o 592 of 2570 ps
}
dict set budget_sections abz_lz_select {
  # adv_i: latest adv_i from u_deflate/u_lz_match/_07824_
  set_port_budget adv_i 640 160
  # cmp_ctl_i: latest cmp_ctl_i[141] from u_deflate/u_lz_match/_05918_
  set_port_budget cmp_ctl_i 120 40
  # cmp_cut_o: earliest required cmp_cut_o at u_deflate/u_lz_match/u_window/_3582_
  set_port_budget cmp_cut_o 1150 120
  # cont_i: latest cont_i from u_deflate/u_lz_match/u_window/_2611_
  set_port_budget cont_i 120 40
  # cont_o: earliest required cont_o[47] at u_deflate/u_lz_match/u_window/_3219_
  set_port_budget cont_o 670 0
  # ecc_err_i: latest ecc_err_i from u_deflate/u_lz_match/u_window/_2610_
  set_port_budget ecc_err_i 120 40
  # grp_o: earliest required grp_o[91] at u_deflate/u_lz_match/gain35348
  set_port_budget grp_o 520 -50
  # grp_push_o: earliest required grp_push_o at u_deflate/u_lz_match/u_outq.u_grp_fifo/_2455_
  set_port_budget grp_push_o 400 30
  # len_i: latest len_i[297] from u_deflate/u_lz_match/u_window/_2770_
  set_port_budget len_i 130 40
  # len_o: earliest required len_o[5] at u_deflate/u_lz_match/gain35307
  set_port_budget len_o 180 20
  # len_push_o: earliest required len_push_o at u_deflate/u_lz_match/_07174_
  set_port_budget len_push_o 450 50
  # out_ctl_i: latest out_ctl_i[141] from u_deflate/u_lz_match/_05888_
  set_port_budget out_ctl_i 150 40
  # sel_ctl_i: latest sel_ctl_i[139] from u_deflate/u_lz_match/_05901_
  set_port_budget sel_ctl_i 120 40
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # adv_i to grp_push_o 149 of 1960 ps, cmp_ctl_i to cmp_cut_o 242 of 1730 ps, cont_i to grp_o 495
  # of 2360 ps, len_i to cont_o 961 of 2200 ps, len_i to grp_o 557 of 2350 ps, len_i to len_o 529 of
  # 2690 ps, len_i to len_push_o 482 of 2420 ps, out_ctl_i to grp_o 28 of 2330 ps, out_ctl_i to
  # grp_push_o 84 of 2450 ps, sel_ctl_i to grp_o 435 of 2360 ps
}
dict set budget_sections abz_lz_save {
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
dict set budget_sections abz_lz_save_sum {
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
dict set budget_sections abz_tok_hist {
  # cnt_bank_i: latest cnt_bank_i from u_deflate/u_tok_buf/_3180_
  set_port_budget cnt_bank_i 130 50
  # cnt_bytes_i: latest cnt_bytes_i[9] from u_deflate/gain122601
  set_port_budget cnt_bytes_i 180 60
  # cnt_lit_i: latest cnt_lit_i[0] from u_deflate/u_tok_buf/_6618_
  set_port_budget cnt_lit_i 390 60
  # cnt_match_i: latest cnt_match_i[2] from u_deflate/u_lz_match/u_outq.u_grp_fifo/_5486_
  set_port_budget cnt_match_i 140 50
  # cnt_starts_i: latest cnt_starts_i[72] from u_deflate/u_tok_buf/gain59459
  set_port_budget cnt_starts_i 500 50
  # cnt_valid_i: latest cnt_valid_i from u_deflate/u_tok_buf/_5252_
  set_port_budget cnt_valid_i 700 160
  # hist_rd_dist_cnt_o: earliest required hist_rd_dist_cnt_o[16] at
  # u_deflate/u_huff_tree/dist_cnt_q[16]$_DFF_P_
  set_port_budget hist_rd_dist_cnt_o 30 -10
  # hist_rd_dist_sym_i: latest hist_rd_dist_sym_i[0] from u_deflate/u_huff_tree/_06687_
  set_port_budget hist_rd_dist_sym_i 230 60
  # hist_rd_en_i: latest hist_rd_en_i from u_deflate/gain103139
  set_port_budget hist_rd_en_i 270 100
  # hist_rd_ll_cnt_o: earliest required hist_rd_ll_cnt_o[0] at
  # u_deflate/u_huff_tree/ll_cnt_q[0]$_DFF_P_
  set_port_budget hist_rd_ll_cnt_o 30 -10
  # hist_rd_ll_sym_i: latest hist_rd_ll_sym_i[4] from u_deflate/u_huff_tree/_05278_
  set_port_budget hist_rd_ll_sym_i 150 40
  # hist_release_i: latest hist_release_i from u_deflate/u_tok_buf/gain84805
  set_port_budget hist_release_i 310 60
  # init_done_o: earliest required init_done_o at u_deflate/u_tok_buf/_3505_
  set_port_budget init_done_o 1060 60
  # rd_bank_i: latest rd_bank_i from u_deflate/u_tok_buf/_3632_
  set_port_budget rd_bank_i 130 50
}
dict set budget_sections abz_huff_hdr {
  # cl_first_code_i: latest cl_first_code_i[75] from
  # u_deflate/u_huff_tree/u_cl_build.u_canon/first_code_o[75]$_DFF_P_
  set_port_budget cl_first_code_i 110 40
  # cl_rd_len_i: latest cl_rd_len_i[2] from u_deflate/u_huff_tree/u_cl_build.u_rank/_2871_
  set_port_budget cl_rd_len_i 550 50
  # cl_rd_sym_o: earliest required cl_rd_sym_o[0] at u_deflate/u_huff_tree/u_cl_build.u_rank/_1582_
  set_port_budget cl_rd_sym_o 360 20
  # done_o: earliest required done_o at u_deflate/u_huff_tree/_06315_
  set_port_budget done_o 160 40
  # hdist_i: latest hdist_i[0] from u_deflate/u_huff_tree/_05272_
  set_port_budget hdist_i 160 40
  # hdr_bits_o: earliest required hdr_bits_o[0] at u_deflate/u_huff_tree/_05324_
  set_port_budget hdr_bits_o 950 10
  # hlit_i: latest hlit_i[0] from u_deflate/u_huff_tree/_05432_
  set_port_budget hlit_i 150 40
  # item_count_i: latest item_count_i[1] from u_deflate/u_huff_tree/gain93403
  set_port_budget item_count_i 300 40
  # item_rd_en_o: earliest required item_rd_en_o at u_deflate/u_huff_tree/u_pass/gain36656
  set_port_budget item_rd_en_o 300 0
  # item_rd_i: latest item_rd_i[24] from u_deflate/u_huff_tree/gain93374
  set_port_budget item_rd_i 360 60
  # item_rd_row_o: earliest required item_rd_row_o[2] at u_deflate/u_huff_tree/u_pass/_09666_
  set_port_budget item_rd_row_o 330 -20
  # start_i: latest start_i from u_deflate/u_huff_tree/_06305_
  set_port_budget start_i 290 70
  # word_addr_o: earliest required word_addr_o[3] at u_deflate/u_huff_tree/_05844_
  set_port_budget word_addr_o 480 10
  # word_o: earliest required word_o[18] at u_deflate/u_huff_tree/_05956_
  set_port_budget word_o 270 -20
  # word_valid_o: earliest required word_valid_o at u_deflate/u_huff_tree/_05506_
  set_port_budget word_valid_o 850 -10
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # item_count_i to item_rd_en_o 393 of 2400 ps, start_i to cl_rd_sym_o 296 of 2350 ps
}
dict set budget_sections abz_huff_pass {
  # body_bits_o: earliest required body_bits_o[1] at u_deflate/u_huff_tree/_05326_
  set_port_budget body_bits_o 950 20
  # cl_freq_o: earliest required cl_freq_o[136] at u_deflate/u_huff_tree/_06467_
  set_port_budget cl_freq_o 1070 90
  # code_rd_data_o: earliest required code_rd_data_o[37] at u_deflate/u_huff_tree/_10023_
  set_port_budget code_rd_data_o 90 10
  # code_rd_en_i: latest code_rd_en_i from u_deflate/u_huff_tree/_09512_
  set_port_budget code_rd_en_i 580 100
  # code_rd_pair_i: latest code_rd_pair_i[1] from u_deflate/u_huff_tree/_05230_
  set_port_budget code_rd_pair_i 140 50
  # dist_count_i: latest dist_count_i[4] from u_deflate/u_huff_tree/_05448_
  set_port_budget dist_count_i 260 40
  # dist_rd_len_i: latest dist_rd_len_i[7] from u_deflate/u_huff_tree/u_dist_build.u_rank/_7796_
  set_port_budget dist_rd_len_i 570 60
  # dist_rd_sym_o: earliest required dist_rd_sym_o[1] at u_deflate/u_huff_tree/gain75432
  set_port_budget dist_rd_sym_o 410 10
  # done_o: earliest required done_o at u_deflate/u_huff_tree/gain135658
  set_port_budget done_o 650 30
  # freq_dist_i: latest freq_dist_i[9] from u_deflate/u_huff_tree/gain141413
  set_port_budget freq_dist_i 140 50
  # freq_ll_i: latest freq_ll_i[10] from u_deflate/u_huff_tree/gain141359
  set_port_budget freq_ll_i 140 50
  # freq_sym_i: latest freq_sym_i[3] from u_deflate/u_huff_tree/gain84858
  set_port_budget freq_sym_i 330 50
  # freq_wr_i: latest freq_wr_i from u_deflate/u_huff_tree/gain103131
  set_port_budget freq_wr_i 270 110
  # item_count_o: earliest required item_count_o[1] at u_deflate/u_huff_tree/gain93403
  set_port_budget item_count_o 810 20
  # item_rd_en_i: latest item_rd_en_i from u_deflate/u_huff_tree/u_hdr/_12771_
  set_port_budget item_rd_en_i 770 70
  # item_rd_o: earliest required item_rd_o[1] at u_deflate/u_huff_tree/gain93361
  set_port_budget item_rd_o 980 20
  # item_rd_row_i: latest item_rd_row_i[6] from u_deflate/u_huff_tree/u_hdr/_12928_
  set_port_budget item_rd_row_i 390 60
  # ll_count_i: latest ll_count_i[9] from u_deflate/u_huff_tree/_10242_
  set_port_budget ll_count_i 440 50
  # ll_first_code_i: latest ll_first_code_i[208] from
  # u_deflate/u_huff_tree/u_ll_build.u_canon/first_code_o[208]$_DFF_P_
  set_port_budget ll_first_code_i 110 40
  # ll_rd_len_i: latest ll_rd_len_i[2] from u_deflate/u_huff_tree/u_ll_build.u_rank/_07405_
  set_port_budget ll_rd_len_i 630 70
  # ll_rd_sym_o: earliest required ll_rd_sym_o[2] at
  # u_deflate/u_huff_tree/u_ll_build.u_rank/g_rank_port[0].u_rank/_06541_
  set_port_budget ll_rd_sym_o 480 10
  # pairs_written_o: earliest required pairs_written_o[0] at u_deflate/u_huff_tree/_09483_
  set_port_budget pairs_written_o 620 30
  # start_i: latest start_i from u_deflate/u_huff_tree/_06287_
  set_port_budget start_i 370 100
}
dict set budget_sections abz_cmd_queue {
  # cfg_i: latest cfg_i[41] from u_cmd.u_regs/_10920_
  set_port_budget cfg_i 130 40
  # discard_i: latest discard_i from u_cmd.u_cpl/_17766_
  set_port_budget discard_i 770 80
  # dispatch_i: latest dispatch_i from u_cmd.u_dispatch/_12432_
  set_port_budget dispatch_i 1460 180
  # dispatch_ok_o: earliest required dispatch_ok_o at u_cmd.u_dispatch/_11870_
  set_port_budget dispatch_ok_o 1460 30
  # engine_enable_i: latest engine_enable_i from u_cmd.u_regs/_09700_
  set_port_budget engine_enable_i 140 50
  # evt_data_i: latest evt_data_i[4] from gain95281
  set_port_budget evt_data_i 340 60
  # evt_kind_i: latest evt_kind_i[0] from gain26886
  set_port_budget evt_kind_i 830 80
  # evt_valid_i: latest evt_valid_i from _38_
  set_port_budget evt_valid_i 820 60
  # fetch_done_i: latest fetch_done_i from u_cmd.u_fetch/_12661_
  set_port_budget fetch_done_i 590 80
  # fetch_err_i: latest fetch_err_i from u_cmd.u_fetch/_24345_
  set_port_budget fetch_err_i 320 60
  # fetch_idx_o: earliest required fetch_idx_o[5] at u_cmd.u_fetch/_13880_
  set_port_budget fetch_idx_o 730 60
  # fetch_issue_i: latest fetch_issue_i from u_cmd.u_fetch/_12695_
  set_port_budget fetch_issue_i 860 90
  # fetch_want_o: earliest required fetch_want_o at u_cmd.u_fetch/gain86090
  set_port_budget fetch_want_o 600 30
  # head_wait_i: latest head_wait_i from u_cmd.u_fetch/head_o[98]$_DFFE_PP_
  set_port_budget head_wait_i 110 40
  # irq_o: earliest required irq_o at u_cmd.u_regs/_18786_
  set_port_budget irq_o 170 20
  # jobs_i: latest jobs_i[0] from u_cmd.u_cpl/_14772_
  set_port_budget jobs_i 160 40
  # load_busy_i: latest load_busy_i from u_cmd.u_load/_14178_
  set_port_budget load_busy_i 300 70
  # rec_busy_i: latest rec_busy_i from u_cmd.u_cpl/_14766_
  set_port_budget rec_busy_i 130 40
  # rec_fail_i: latest rec_fail_i from u_cmd.u_cpl/_17756_
  set_port_budget rec_fail_i 710 120
  # rec_fail_slot_i: latest rec_fail_slot_i[15] from u_cmd.u_cpl/_28365_
  set_port_budget rec_fail_slot_i 600 100
  # rec_mode_o: earliest required rec_mode_o[1] at gain142437
  set_port_budget rec_mode_o 1840 40
  # rec_ok_i: latest rec_ok_i from u_cmd.u_cpl/_17752_
  set_port_budget rec_ok_i 570 100
  # resv_phase_o: earliest required resv_phase_o at u_cmd.u_dispatch/_21399_
  set_port_budget resv_phase_o 340 70
  # resv_slot_o: earliest required resv_slot_o[2] at u_cmd.u_dispatch/_12883_
  set_port_budget resv_slot_o 350 70
  # sq_next_o: earliest required sq_next_o[0] at u_cmd.u_dispatch/_12696_
  set_port_budget sq_next_o 340 70
  # stat_o: earliest required stat_o[122] at u_cmd.u_regs/_11148_
  set_port_budget stat_o 890 10
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # cfg_i to sq_next_o 188 of 2530 ps, engine_enable_i to dispatch_ok_o 78 of 1400 ps,
  # engine_enable_i to fetch_want_o 86 of 2260 ps, head_wait_i to dispatch_ok_o 8 of 1430 ps, jobs_i
  # to dispatch_ok_o 132 of 1380 ps, jobs_i to stat_o 187 of 1950 ps, load_busy_i to stat_o 103 of
  # 1810 ps
}
dict set budget_sections abz_cmd_fetch {
  # cfg_i: latest cfg_i[973] from u_cmd.u_regs/_10170_
  set_port_budget cfg_i 120 40
  # done_o: earliest required done_o[7] at u_cmd.g_queue[7].g_present.u_queue/_3035_
  set_port_budget done_o 360 10
  # err_o: earliest required err_o at u_cmd.g_queue[6].g_present.u_queue/_3036_
  set_port_budget err_o 360 40
  # head_o: earliest required head_o[2288] at gain142223
  set_port_budget head_o 1660 20
  # idle_o: earliest required idle_o at _36_
  set_port_budget idle_o 120 10
  # idx_i: latest idx_i[96] from u_cmd.g_queue[6].g_present.u_queue/_1871_
  set_port_budget idx_i 150 40
  # issue_o: earliest required issue_o[3] at u_cmd.g_queue[3].g_present.u_queue/_3356_
  set_port_budget issue_o 60 0
  # sqe_i: latest sqe_i[135] from gain133221
  set_port_budget sqe_i 140 40
  # sqe_ready_o: earliest required sqe_ready_o at u_dma_rd/g_sqe.u_sqe/_4695_
  set_port_budget sqe_ready_o 780 40
  # sqe_req_o: earliest required sqe_req_o[23] at u_dma_rd/g_sqe.u_sqe/_2947_
  set_port_budget sqe_req_o 690 0
  # sqe_req_ready_i: latest sqe_req_ready_i from u_dma_rd/g_sqe.u_sqe/_2958_
  set_port_budget sqe_req_ready_i 270 80
  # sqe_req_valid_o: earliest required sqe_req_valid_o at u_dma_rd/g_sqe.u_sqe/_2959_
  set_port_budget sqe_req_valid_o 520 50
  # sqe_valid_i: latest sqe_valid_i from u_dma_rd/g_sqe.u_sqe/_5193_
  set_port_budget sqe_valid_i 190 50
  # state_o: earliest required state_o[5] at u_cmd.u_load/_14297_
  set_port_budget state_o 280 0
  # state_req_addr_i: latest state_req_addr_i[51] from u_cmd.u_load/_08021_
  set_port_budget state_req_addr_i 230 40
  # state_req_ready_o: earliest required state_req_ready_o at gain65703
  set_port_budget state_req_ready_o 200 20
  # state_req_valid_i: latest state_req_valid_i from u_cmd.u_load/_08045_
  set_port_budget state_req_valid_i 200 70
  # state_valid_o: earliest required state_valid_o at u_cmd.u_load/_10028_
  set_port_budget state_valid_o 330 20
  # want_i: latest want_i[3] from u_cmd.g_queue[3].g_present.u_queue/_3343_
  set_port_budget want_i 330 60
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # sqe_i to done_o 112 of 2500 ps, sqe_i to err_o 216 of 2500 ps, sqe_i to state_o 21 of 2580 ps,
  # sqe_req_ready_i to state_req_ready_o 179 of 2530 ps, sqe_valid_i to done_o 175 of 2450 ps,
  # sqe_valid_i to state_valid_o 26 of 2480 ps, state_req_valid_i to state_req_ready_o 157 of 2600
  # ps, want_i to issue_o 452 of 2610 ps
}
dict set budget_sections abz_cmd_load {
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
dict set budget_sections abz_cmd_dispatch {
  # alloc_o: earliest required alloc_o[182] at gain5530
  set_port_budget alloc_o 490 10
  # alloc_valid_o: earliest required alloc_valid_o at u_cmd.u_cpl/_15317_
  set_port_budget alloc_valid_o 420 20
  # cdst_req_o: earliest required cdst_req_o[33] at u_dma_wr/u_cout/_24251_
  set_port_budget cdst_req_o 800 0
  # cdst_req_ready_i: latest cdst_req_ready_i from u_dma_wr/u_cout/_18560_
  set_port_budget cdst_req_ready_i 650 80
  # cdst_req_valid_o: earliest required cdst_req_valid_o at u_dma_wr/u_cout/_24133_
  set_port_budget cdst_req_valid_o 610 10
  # cjob_o: earliest required cjob_o[237] at u_verify/_8159_
  set_port_budget cjob_o 630 10
  # cjob_ready_i: latest cjob_ready_i from u_verify/_7348_
  set_port_budget cjob_ready_i 370 90
  # cjob_valid_o: earliest required cjob_valid_o at u_verify/_7384_
  set_port_budget cjob_valid_o 520 50
  # comp_slot_i: latest comp_slot_i[254] from u_cmd.u_load/_14377_
  set_port_budget comp_slot_i 140 40
  # csrc_req_o: earliest required csrc_req_o[8] at u_dma_rd/_1560_
  set_port_budget csrc_req_o 1100 0
  # csrc_req_ready_i: latest csrc_req_ready_i from u_dma_rd/u_csrc.u_walk/_3385_
  set_port_budget csrc_req_ready_i 520 70
  # csrc_req_valid_o: earliest required csrc_req_valid_o at u_dma_rd/_1566_
  set_port_budget csrc_req_valid_o 1020 10
  # ddst_req_o: earliest required ddst_req_o[33] at u_dma_wr/g_dout.u_dout/_24135_
  set_port_budget ddst_req_o 800 0
  # ddst_req_ready_i: latest ddst_req_ready_i from u_dma_wr/g_dout.u_dout/_18512_
  set_port_budget ddst_req_ready_i 630 80
  # ddst_req_valid_o: earliest required ddst_req_valid_o at u_dma_wr/g_dout.u_dout/_24018_
  set_port_budget ddst_req_valid_o 610 10
  # decomp_slot_i: latest decomp_slot_i[254] from u_cmd.u_load/_14382_
  set_port_budget decomp_slot_i 160 40
  # dispatch_o: earliest required dispatch_o[7] at u_cmd.g_queue[7].g_present.u_queue/_2190_
  set_port_budget dispatch_o 420 20
  # dispatch_ok_i: latest dispatch_ok_i[5] from u_cmd.g_queue[5].g_present.u_queue/_3347_
  set_port_budget dispatch_ok_i 300 50
  # djob_o: earliest required djob_o[238] at u_verify/_5466_
  set_port_budget djob_o 840 10
  # djob_ready_i: latest djob_ready_i from u_verify/_7351_
  set_port_budget djob_ready_i 400 80
  # djob_valid_o: earliest required djob_valid_o at u_verify/_5153_
  set_port_budget djob_valid_o 1060 30
  # dsrc_req_o: earliest required dsrc_req_o[33] at u_dma_rd/g_dsrc.u_dsrc.u_walk/_1990_
  set_port_budget dsrc_req_o 760 0
  # dsrc_req_ready_i: latest dsrc_req_ready_i from u_dma_rd/g_dsrc.u_dsrc.u_walk/_3385_
  set_port_budget dsrc_req_ready_i 510 70
  # dsrc_req_valid_o: earliest required dsrc_req_valid_o at u_dma_rd/g_dsrc.u_dsrc.u_walk/_2010_
  set_port_budget dsrc_req_valid_o 570 10
  # head_i: latest head_i[1831] from gain142225
  set_port_budget head_i 140 40
  # idle_o: earliest required idle_o at _37_
  set_port_budget idle_o 80 0
  # load_failed_i: latest load_failed_i[7] from u_cmd.u_load/_14206_
  set_port_budget load_failed_i 360 90
  # load_ready_i: latest load_ready_i[7] from u_cmd.u_load/_14204_
  set_port_budget load_ready_i 330 80
  # resv_phase_i: latest resv_phase_i[6] from u_cmd.g_queue[6].g_present.u_queue/_1726_
  set_port_budget resv_phase_i 120 40
  # resv_slot_i: latest resv_slot_i[96] from u_cmd.g_queue[6].g_present.u_queue/_1813_
  set_port_budget resv_slot_i 180 40
  # sq_next_i: latest sq_next_i[110] from u_cmd.g_queue[6].g_present.u_queue/_1914_
  set_port_budget sq_next_i 640 60
  # tags_free_i: latest tags_free_i[0] from gain142288
  set_port_budget tags_free_i 130 40
  # weight_i: latest weight_i[29] from u_cmd.u_regs/_10420_
  set_port_budget weight_i 120 40
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # head_i to alloc_valid_o 414 of 2440 ps, tags_free_i to alloc_o 1181 of 2380 ps, tags_free_i to
  # alloc_valid_o 507 of 2450 ps, tags_free_i to dispatch_o 1143 of 2450 ps
}
dict set budget_sections abz_cmd_cpl {
  # alloc_i: latest alloc_i[171] from u_cmd.u_dispatch/_21797_
  set_port_budget alloc_i 1490 60
  # alloc_valid_i: latest alloc_valid_i from gain26916
  set_port_budget alloc_valid_i 850 200
  # cctx_done_i: latest cctx_done_i[40] from u_dma_wr/g_cctx.u_cctx.u_chan/_11992_
  set_port_budget cctx_done_i 120 40
  # cctx_done_ready_o: earliest required cctx_done_ready_o at gain111195
  set_port_budget cctx_done_ready_o 440 -10
  # cctx_done_valid_i: latest cctx_done_valid_i from u_dma_wr/g_cctx.u_cctx.u_chan/_11983_
  set_port_budget cctx_done_valid_i 130 50
  # cdone_i: latest cdone_i[261] from u_verify/_3968_
  set_port_budget cdone_i 860 70
  # cdone_ready_o: earliest required cdone_ready_o at u_verify/_7335_
  set_port_budget cdone_ready_o 370 10
  # cdone_valid_i: latest cdone_valid_i from u_verify/_7330_
  set_port_budget cdone_valid_i 700 60
  # cfg_i: latest cfg_i[1250] from u_cmd.u_regs/_09776_
  set_port_budget cfg_i 120 40
  # cwr_done_i: latest cwr_done_i[36] from u_dma_wr/u_cout/_12047_
  set_port_budget cwr_done_i 130 40
  # cwr_done_ready_o: earliest required cwr_done_ready_o at u_dma_wr/u_cout/_18249_
  set_port_budget cwr_done_ready_o 300 10
  # cwr_done_valid_i: latest cwr_done_valid_i from u_dma_wr/u_cout/_12041_
  set_port_budget cwr_done_valid_i 140 50
  # dctx_done_i: latest dctx_done_i[41] from u_dma_wr/g_dctx.u_dctx.u_chan/_11993_
  set_port_budget dctx_done_i 120 40
  # dctx_done_ready_o: earliest required dctx_done_ready_o at u_dma_wr/g_dctx.u_dctx.u_chan/_17833_
  set_port_budget dctx_done_ready_o 350 10
  # dctx_done_valid_i: latest dctx_done_valid_i from u_dma_wr/g_dctx.u_dctx.u_chan/_11983_
  set_port_budget dctx_done_valid_i 130 40
  # ddone_i: latest ddone_i[251] from u_verify/_7910_
  set_port_budget ddone_i 410 60
  # ddone_ready_o: earliest required ddone_ready_o at u_verify/_3256_
  set_port_budget ddone_ready_o 250 20
  # ddone_valid_i: latest ddone_valid_i from u_verify/_7329_
  set_port_budget ddone_valid_i 300 60
  # discard_o: earliest required discard_o[7] at u_cmd.g_queue[7].g_present.u_queue/_3181_
  set_port_budget discard_o 370 10
  # dwr_done_i: latest dwr_done_i[43] from u_dma_wr/g_dout.u_dout/_11982_
  set_port_budget dwr_done_i 120 40
  # dwr_done_ready_o: earliest required dwr_done_ready_o at u_dma_wr/g_dout.u_dout/_17833_
  set_port_budget dwr_done_ready_o 350 10
  # dwr_done_valid_i: latest dwr_done_valid_i from u_dma_wr/g_dout.u_dout/_11983_
  set_port_budget dwr_done_valid_i 130 50
  # idle_o: earliest required idle_o at _36_
  set_port_budget idle_o 120 10
  # jobs_o: earliest required jobs_o[28] at u_cmd.g_queue[5].g_present.u_queue/_3345_
  set_port_budget jobs_o 1580 60
  # rec_busy_o: earliest required rec_busy_o[4] at u_cmd.g_queue[4].g_present.u_queue/_2412_
  set_port_budget rec_busy_o 720 120
  # rec_done_i: latest rec_done_i[40] from u_dma_wr/g_rec.u_rec/_11992_
  set_port_budget rec_done_i 120 40
  # rec_done_ready_o: earliest required rec_done_ready_o at u_dma_wr/g_rec.u_rec/_17833_
  set_port_budget rec_done_ready_o 350 10
  # rec_done_valid_i: latest rec_done_valid_i from u_dma_wr/g_rec.u_rec/_11983_
  set_port_budget rec_done_valid_i 130 50
  # rec_fail_o: earliest required rec_fail_o[7] at u_cmd.g_queue[7].g_present.u_queue/_3077_
  set_port_budget rec_fail_o 300 40
  # rec_fail_slot_o: earliest required rec_fail_slot_o[8] at
  # u_cmd.g_queue[3].g_present.u_queue/_3123_
  set_port_budget rec_fail_slot_o 160 40
  # rec_mode_i: latest rec_mode_i[4] from u_cmd.g_queue[2].g_present.u_queue/_1966_
  set_port_budget rec_mode_i 230 30
  # rec_o: earliest required rec_o[169] at u_dma_wr/g_rec.u_rec/_12949_
  set_port_budget rec_o 490 10
  # rec_ok_o: earliest required rec_ok_o[7] at u_cmd.g_queue[7].g_present.u_queue/_2087_
  set_port_budget rec_ok_o 770 60
  # rec_ready_i: latest rec_ready_i from u_dma_wr/g_rec.u_rec/_24015_
  set_port_budget rec_ready_i 970 90
  # rec_req_o: earliest required rec_req_o[56] at u_dma_wr/g_rec.u_rec/_24158_
  set_port_budget rec_req_o 130 0
  # rec_req_ready_i: latest rec_req_ready_i from u_dma_wr/g_rec.u_rec/_18512_
  set_port_budget rec_req_ready_i 230 70
  # rec_req_valid_o: earliest required rec_req_valid_o at u_dma_wr/g_rec.u_rec/_18511_
  set_port_budget rec_req_valid_o 320 10
  # rec_valid_o: earliest required rec_valid_o at u_dma_wr/g_rec.u_rec/_12187_
  set_port_budget rec_valid_o 830 30
  # tags_free_o: earliest required tags_free_o[11] at gain142287
  set_port_budget tags_free_o 1890 30
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # rec_done_i to discard_o 578 of 2510 ps, rec_done_i to rec_fail_o 550 of 2580 ps, rec_done_i to
  # rec_fail_slot_o 480 of 2720 ps, rec_done_i to rec_ok_o 450 of 2110 ps
}
dict set budget_sections abz_cmd_regs {
  # axi_idle_i: latest axi_idle_i from _23_
  set_port_budget axi_idle_i 670 70
  # ecc_corr_cnt_i: latest ecc_corr_cnt_i[92] from u_integrity/_1049_
  set_port_budget ecc_corr_cnt_i 160 40
  # ecc_inj_arm_o: earliest required ecc_inj_arm_o[5] at u_integrity/_1826_
  set_port_budget ecc_inj_arm_o 80 0
  # ecc_inj_dual_o: earliest required ecc_inj_dual_o at u_integrity/_1818_
  set_port_budget ecc_inj_dual_o 90 0
  # ecc_uncorr_cnt_i: latest ecc_uncorr_cnt_i[88] from u_integrity/_0950_
  set_port_budget ecc_uncorr_cnt_i 150 40
  # engine_enable_o: earliest required engine_enable_o at u_cmd.g_queue[5].g_present.u_queue/_3344_
  set_port_budget engine_enable_o 1540 10
  # irq_i: latest irq_i[6] from u_cmd.g_queue[6].g_present.u_queue/_1721_
  set_port_budget irq_i 100 40
  # q_cfg_o: earliest required q_cfg_o[375] at u_cmd.u_dispatch/_12009_
  set_port_budget q_cfg_o 1210 10
  # q_stat_i: latest q_stat_i[490] from u_cmd.g_queue[3].g_present.u_queue/_3458_
  set_port_budget q_stat_i 390 40
  # quiescent_i: latest quiescent_i from _22_
  set_port_budget quiescent_i 100 40
  # reg_evt_o: earliest required reg_evt_o[1] at gain104531
  set_port_budget reg_evt_o 850 20
  # s_axil_araddr_i, s_axil_arready_o, s_axil_arvalid_i, s_axil_awaddr_i, s_axil_awready_o,
  # s_axil_awvalid_i, s_axil_bready_i, s_axil_bresp_o, s_axil_bvalid_o, s_axil_rdata_o,
  # s_axil_rready_i, s_axil_rresp_o, s_axil_rvalid_o, s_axil_wdata_i, s_axil_wready_o,
  # s_axil_wstrb_i, s_axil_wvalid_i meet only engine ports or constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # q_stat_i to reg_evt_o 381 of 1760 ps
}
dict set budget_sections {abz_rr_arb N 8} {
  # advance_i: latest advance_i from u_dma_rd/gain18041
  set_port_budget advance_i 1200 110
  # gnt_idx_o: earliest required gnt_idx_o[1] at u_dma_rd/_1875_
  set_port_budget gnt_idx_o 390 50
  # gnt_o: earliest required gnt_o[1] at u_dma_rd/_1819_
  set_port_budget gnt_o 720 30
  # req_i: latest req_i[7] from u_dma_rd/_1862_
  set_port_budget req_i 930 70
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # req_i to gnt_idx_o 371 of 1680 ps, req_i to gnt_o 398 of 1350 ps
}
dict set budget_sections abz_dma_rd_chan {
  # ar_gnt_i: latest ar_gnt_i from u_dma_rd/_1819_
  set_port_budget ar_gnt_i 1350 110
  # ar_o: earliest required ar_o[0] at u_dma_rd/_1911_
  set_port_budget ar_o 200 30
  # ar_req_o: earliest required ar_req_o at u_dma_rd/gain27866
  set_port_budget ar_req_o 1260 40
  # ext_abandon_o: earliest required ext_abandon_o at u_dma_rd/u_csrc.u_walk/_3377_
  set_port_budget ext_abandon_o 90 0
  # ext_dict_i: latest ext_dict_i from u_dma_rd/_1570_
  set_port_budget ext_dict_i 440 110
  # ext_i: latest ext_i[40] from u_dma_rd/_1722_
  set_port_budget ext_i 490 40
  # ext_ready_o: earliest required ext_ready_o at u_dma_rd/g_dsrc.u_dsrc.u_walk/_1949_
  set_port_budget ext_ready_o 650 0
  # ext_valid_i: latest ext_valid_i from u_dma_rd/_3080_
  set_port_budget ext_valid_i 480 50
  # idle_o: earliest required idle_o at u_dma_rd/_3038_
  set_port_budget idle_o 310 40
  # out_o: earliest required out_o[10] at u_verify/_3903_
  set_port_budget out_o 520 0
  # out_ready_i: latest out_ready_i from u_verify/_7361_
  set_port_budget out_ready_i 340 50
  # out_valid_o: earliest required out_valid_o at u_verify/_7355_
  set_port_budget out_valid_o 520 20
  # r_data_i: latest r_data_i[255] from u_dma_rd/gain142732
  set_port_budget r_data_i 1110 130
  # r_valid_i: latest r_valid_i from u_dma_rd/_1872_
  set_port_budget r_valid_i 1150 80
  # abort_i, r_err_i meet only engine ports or constants, so the default budget stays
}
dict set budget_sections {abz_dma_rd_chan DataDepth 8 InfoDepth 8} {
  # ar_gnt_i: latest ar_gnt_i from u_dma_rd/_1820_
  set_port_budget ar_gnt_i 1370 120
  # ar_o: earliest required ar_o[1] at u_dma_rd/_3053_
  set_port_budget ar_o 200 30
  # ar_req_o: earliest required ar_req_o at u_dma_rd/u_arb/_316_
  set_port_budget ar_req_o 1160 40
  # ext_i: latest ext_i[93] from u_cmd.u_fetch/_12551_
  set_port_budget ext_i 110 40
  # ext_ready_o: earliest required ext_ready_o at u_cmd.u_fetch/_12586_
  set_port_budget ext_ready_o 370 20
  # ext_valid_i: latest ext_valid_i from u_cmd.u_fetch/_12494_
  set_port_budget ext_valid_i 130 50
  # idle_o: earliest required idle_o at u_dma_rd/_3038_
  set_port_budget idle_o 310 40
  # out_o: earliest required out_o[114] at gain133237
  set_port_budget out_o 860 0
  # out_ready_i: latest out_ready_i from u_cmd.u_fetch/_12489_
  set_port_budget out_ready_i 120 40
  # out_valid_o: earliest required out_valid_o at u_cmd.u_fetch/_12620_
  set_port_budget out_valid_o 560 30
  # r_data_i: latest r_data_i[255] from u_dma_rd/gain142734
  set_port_budget r_data_i 1080 130
  # r_err_i: latest r_err_i from u_dma_rd/gain142481
  set_port_budget r_err_i 1080 130
  # r_valid_i: latest r_valid_i from u_dma_rd/_1873_
  set_port_budget r_valid_i 1150 80
  # abort_i, ext_abandon_o, ext_dict_i meet only engine ports or constants, so the default budget
  # stays
}
dict set budget_sections {abz_dma_rd_chan DataDepth 32 InfoDepth 16 ReadErr ErrDictRead} {
  # ar_gnt_i: latest ar_gnt_i from u_dma_rd/gain3158
  set_port_budget ar_gnt_i 1570 100
  # ar_o: earliest required ar_o[1] at u_dma_rd/gain42066
  set_port_budget ar_o 260 30
  # ar_req_o: earliest required ar_req_o at u_dma_rd/_1821_
  set_port_budget ar_req_o 1230 50
  # ext_i: latest ext_i[24] from u_inflate/_11765_
  set_port_budget ext_i 120 40
  # ext_ready_o: earliest required ext_ready_o at u_inflate/_23650_
  set_port_budget ext_ready_o 70 -10
  # ext_valid_i: latest ext_valid_i from u_inflate/_11767_
  set_port_budget ext_valid_i 110 40
  # idle_o: earliest required idle_o at u_dma_rd/_3038_
  set_port_budget idle_o 310 40
  # out_o: earliest required out_o[9] at gain134595
  set_port_budget out_o 1140 20
  # out_ready_i: latest out_ready_i from u_inflate/u_copy/_22645_
  set_port_budget out_ready_i 670 80
  # out_valid_o: earliest required out_valid_o at u_inflate/u_copy/_15231_
  set_port_budget out_valid_o 870 10
  # r_data_i: latest r_data_i[255] from u_dma_rd/gain142732
  set_port_budget r_data_i 1110 140
  # r_err_i: latest r_err_i from u_dma_rd/gain142482
  set_port_budget r_err_i 1080 130
  # r_valid_i: latest r_valid_i from u_dma_rd/_3079_
  set_port_budget r_valid_i 1150 90
  # abort_i, ext_abandon_o, ext_dict_i meet only engine ports or constants, so the default budget
  # stays
}
dict set budget_sections abz_dma_rd_pack {
  # err_abort_o: earliest required err_abort_o at u_dma_rd/g_sqe.u_sqe/_5215_
  set_port_budget err_abort_o 160 10
  # flush_i: latest flush_i from u_dma_rd/u_csrc.u_walk/u_list/_5262_
  set_port_budget flush_i 1020 60
  # idle_o: earliest required idle_o at u_dma_rd/g_dsrc.u_ddict/_7284_
  set_port_budget idle_o 440 50
  # item_i: latest item_i[16] from u_dma_rd/u_csrc.u_data/gain133081
  set_port_budget item_i 140 40
  # item_ready_o: earliest required item_ready_o at u_dma_rd/g_dsrc.u_dsrc.u_data/_2511_
  set_port_budget item_ready_o 700 0
  # item_valid_i: latest item_valid_i from u_dma_rd/u_csrc.u_walk/u_list/_2750_
  set_port_budget item_valid_i 140 40
  # job_done_o: earliest required job_done_o at u_dma_rd/u_csrc.u_walk/u_list/_3096_
  set_port_budget job_done_o 520 0
  # out_o: earliest required out_o[9] at gain134595
  set_port_budget out_o 1140 0
  # out_ready_i: latest out_ready_i from u_dma_rd/g_dsrc.u_ddict/_6310_
  set_port_budget out_ready_i 730 50
  # out_valid_o: earliest required out_valid_o at u_dma_rd/g_dsrc.u_ddict/_7281_
  set_port_budget out_valid_o 910 10
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # item_i to err_abort_o 245 of 2700 ps, item_i to item_ready_o 356 of 2160 ps, item_i to
  # job_done_o 111 of 2340 ps, item_valid_i to err_abort_o 165 of 2700 ps, item_valid_i to
  # job_done_o 96 of 2340 ps, out_ready_i to err_abort_o 187 of 2110 ps, out_ready_i to job_done_o
  # 118 of 1750 ps
}
dict set budget_sections abz_dma_sg_walk {
  # ar_gnt_i: latest ar_gnt_i from u_dma_rd/_1816_
  set_port_budget ar_gnt_i 1380 90
  # ar_o: earliest required ar_o[1] at u_dma_rd/_3047_
  set_port_budget ar_o 190 30
  # ar_req_o: earliest required ar_req_o at u_dma_rd/u_arb/_327_
  set_port_budget ar_req_o 1170 40
  # ext_o: earliest required ext_o[16] at u_dma_rd/_1757_
  set_port_budget ext_o 800 -20
  # ext_ready_i: latest ext_ready_i from u_dma_wr/u_cout/_24132_
  set_port_budget ext_ready_i 410 60
  # ext_valid_o: earliest required ext_valid_o at u_dma_rd/_3080_
  set_port_budget ext_valid_o 640 20
  # idle_o: earliest required idle_o at u_dma_rd/_3039_
  set_port_budget idle_o 300 20
  # r_data_i: latest r_data_i[254] from u_dma_rd/gain142737
  set_port_budget r_data_i 1080 130
  # r_err_i: latest r_err_i from u_dma_rd/gain142481
  set_port_budget r_err_i 1080 130
  # r_valid_i: latest r_valid_i from u_dma_rd/_1870_
  set_port_budget r_valid_i 1150 80
  # req_i: latest req_i[47] from u_cmd.u_dispatch/_21923_
  set_port_budget req_i 160 40
  # req_ready_o: earliest required req_ready_o at u_dma_wr/u_cout/_18559_
  set_port_budget req_ready_o 320 -10
  # req_valid_i: latest req_valid_i from u_dma_rd/_3084_
  set_port_budget req_valid_i 400 50
  # stop_i: latest stop_i from u_dma_rd/g_dsrc.u_dsrc.u_data/_4227_
  set_port_budget stop_i 340 50
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # ext_ready_i to req_ready_o 142 of 2270 ps, req_i to req_ready_o 300 of 2520 ps
}
dict set budget_sections abz_dma_wr_chan {
  # aw_drop_o: earliest required aw_drop_o at u_dma_wr/gain79175
  set_port_budget aw_drop_o 1060 30
  # aw_gnt_i: latest aw_gnt_i from u_dma_wr/u_arb/_292_
  set_port_budget aw_gnt_i 1520 90
  # aw_o: earliest required aw_o[1] at u_dma_wr/_15533_
  set_port_budget aw_o 290 20
  # aw_req_o: earliest required aw_req_o at u_dma_wr/_14571_
  set_port_budget aw_req_o 960 60
  # b_err_i: latest b_err_i from u_dma_wr/gain143251
  set_port_budget b_err_i 1090 130
  # b_valid_i: latest b_valid_i from u_dma_wr/_14563_
  set_port_budget b_valid_i 1160 50
  # done_o: earliest required done_o[41] at u_cmd.u_cpl/_15689_
  set_port_budget done_o 1240 10
  # done_ready_i: latest done_ready_i from u_cmd.u_cpl/_29484_
  set_port_budget done_ready_i 250 90
  # done_valid_o: earliest required done_valid_o at u_cmd.u_cpl/_15867_
  set_port_budget done_valid_o 920 20
  # ext_i: latest ext_i[8] from u_dma_wr/_07845_
  set_port_budget ext_i 120 40
  # ext_ready_o: earliest required ext_ready_o at u_dma_rd/g_dst_walks.u_cdst_walk/_1949_
  set_port_budget ext_ready_o 650 -10
  # ext_valid_i: latest ext_valid_i from u_dma_wr/_07850_
  set_port_budget ext_valid_i 260 40
  # idle_o: earliest required idle_o at u_dma_wr/_15596_
  set_port_budget idle_o 300 20
  # in_i: latest in_i[48] from u_cmd.u_cpl/_17639_
  set_port_budget in_i 750 40
  # in_ready_o: earliest required in_ready_o at u_deflate/u_lz_match/u_save/_14238_
  set_port_budget in_ready_o 500 0
  # in_valid_i: latest in_valid_i from gain46266
  set_port_budget in_valid_i 560 40
  # req_i: latest req_i[30] from u_dma_wr/_13341_
  set_port_budget req_i 450 40
  # req_ready_o: earliest required req_ready_o at gain89023
  set_port_budget req_ready_o 320 0
  # req_valid_i: latest req_valid_i from u_inflate/u_copy/u_save/_12074_
  set_port_budget req_valid_i 200 40
  # w_o: earliest required w_o[38] at u_dma_wr/_11480_
  set_port_budget w_o 280 20
  # w_ready_i: latest w_ready_i from u_dma_wr/_14550_
  set_port_budget w_ready_i 550 80
  # w_valid_o: earliest required w_valid_o at u_dma_wr/_08232_
  set_port_budget w_valid_o 520 60
  # walk_o: earliest required walk_o[57] at u_dma_wr/_12398_
  set_port_budget walk_o 770 0
  # walk_ready_i: latest walk_ready_i from u_dma_rd/g_dst_walks.u_cdst_walk/_3385_
  set_port_budget walk_ready_i 580 30
  # walk_valid_o: earliest required walk_valid_o at u_dma_rd/g_dst_walks.u_cdst_walk/_2010_
  set_port_budget walk_valid_o 570 10
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # in_valid_i to in_ready_o 350 of 1940 ps, req_i to walk_o 21 of 1780 ps, req_valid_i to
  # req_ready_o 97 of 2480 ps, req_valid_i to walk_valid_o 22 of 2230 ps, walk_ready_i to
  # req_ready_o 98 of 2100 ps
}
dict set budget_sections abz_dma_wr {
  # cctx_done_o: earliest required cctx_done_o[32] at u_cmd.u_cpl/_29322_
  set_port_budget cctx_done_o 370 20
  # cctx_done_ready_i: latest cctx_done_ready_i from gain111195
  set_port_budget cctx_done_ready_i 220 90
  # cctx_done_valid_o: earliest required cctx_done_valid_o at u_cmd.u_cpl/_28942_
  set_port_budget cctx_done_valid_o 320 40
  # cctx_i: latest cctx_i[11] from u_deflate/u_lz_match/u_save/_12702_
  set_port_budget cctx_i 140 40
  # cctx_ready_o: earliest required cctx_ready_o at u_deflate/u_lz_match/u_save/_14238_
  set_port_budget cctx_ready_o 500 0
  # cctx_req_i: latest cctx_req_i[9] from u_deflate/u_lz_match/u_save/_12985_
  set_port_budget cctx_req_i 190 40
  # cctx_req_ready_o: earliest required cctx_req_ready_o at gain98018
  set_port_budget cctx_req_ready_o 130 10
  # cctx_req_valid_i: latest cctx_req_valid_i from u_deflate/u_lz_match/u_save/_12693_
  set_port_budget cctx_req_valid_i 120 40
  # cctx_valid_i: latest cctx_valid_i from u_deflate/u_lz_match/u_save/_12698_
  set_port_budget cctx_valid_i 120 40
  # cdst_ext_i: latest cdst_ext_i[8] from u_dma_rd/g_dst_walks.u_cdst_walk/ext_o[8]$_SDFFCE_PP1P_
  set_port_budget cdst_ext_i 110 40
  # cdst_ext_ready_o: earliest required cdst_ext_ready_o at u_dma_rd/g_dst_walks.u_cdst_walk/_1949_
  set_port_budget cdst_ext_ready_o 650 50
  # cdst_ext_valid_i: latest cdst_ext_valid_i from u_dma_rd/g_dst_walks.u_cdst_walk/_3375_
  set_port_budget cdst_ext_valid_i 130 40
  # cdst_req_i: latest cdst_req_i[116] from u_cmd.u_dispatch/_10758_
  set_port_budget cdst_req_i 110 40
  # cdst_req_ready_o: earliest required cdst_req_ready_o at u_cmd.u_dispatch/_21431_
  set_port_budget cdst_req_ready_o 70 0
  # cdst_req_valid_i: latest cdst_req_valid_i from u_cmd.u_dispatch/_10774_
  set_port_budget cdst_req_valid_i 130 40
  # cdst_walk_o: earliest required cdst_walk_o[33] at u_dma_rd/g_dst_walks.u_cdst_walk/_1990_
  set_port_budget cdst_walk_o 760 0
  # cdst_walk_ready_i: latest cdst_walk_ready_i from u_dma_rd/g_dst_walks.u_cdst_walk/_3385_
  set_port_budget cdst_walk_ready_i 580 70
  # cdst_walk_valid_o: earliest required cdst_walk_valid_o at
  # u_dma_rd/g_dst_walks.u_cdst_walk/_2010_
  set_port_budget cdst_walk_valid_o 570 10
  # cout_i: latest cout_i[9] from u_verify/_7397_
  set_port_budget cout_i 200 80
  # cout_ready_o: earliest required cout_ready_o at u_verify/_7343_
  set_port_budget cout_ready_o 460 30
  # cout_valid_i: latest cout_valid_i from gain46266
  set_port_budget cout_valid_i 560 90
  # cwr_done_o: earliest required cwr_done_o[32] at u_cmd.u_cpl/_24912_
  set_port_budget cwr_done_o 370 10
  # cwr_done_ready_i: latest cwr_done_ready_i from u_cmd.u_cpl/_29484_
  set_port_budget cwr_done_ready_i 250 100
  # cwr_done_valid_o: earliest required cwr_done_valid_o at u_cmd.u_cpl/_24879_
  set_port_budget cwr_done_valid_o 350 40
  # dctx_done_o: earliest required dctx_done_o[32] at u_cmd.u_cpl/_29319_
  set_port_budget dctx_done_o 370 20
  # dctx_done_ready_i: latest dctx_done_ready_i from u_cmd.u_cpl/_29485_
  set_port_budget dctx_done_ready_i 250 100
  # dctx_done_valid_o: earliest required dctx_done_valid_o at u_cmd.u_cpl/_28936_
  set_port_budget dctx_done_valid_o 300 30
  # dctx_i: latest dctx_i[269] from u_inflate/u_copy/u_save/_12179_
  set_port_budget dctx_i 380 50
  # dctx_ready_o: earliest required dctx_ready_o at u_inflate/u_copy/u_save/_11751_
  set_port_budget dctx_ready_o 160 20
  # dctx_req_i: latest dctx_req_i[1] from u_inflate/u_copy/u_save/_22884_
  set_port_budget dctx_req_i 170 40
  # dctx_req_ready_o: earliest required dctx_req_ready_o at gain89023
  set_port_budget dctx_req_ready_o 320 20
  # dctx_req_valid_i: latest dctx_req_valid_i from u_inflate/u_copy/u_save/_12074_
  set_port_budget dctx_req_valid_i 200 60
  # dctx_valid_i: latest dctx_valid_i from u_inflate/u_copy/u_save/_22863_
  set_port_budget dctx_valid_i 160 50
  # ddst_ext_i: latest ddst_ext_i[8] from u_dma_rd/g_dst_walks.u_ddst_walk/ext_o[8]$_SDFFCE_PP1P_
  set_port_budget ddst_ext_i 110 40
  # ddst_ext_ready_o: earliest required ddst_ext_ready_o at u_dma_rd/g_dst_walks.u_ddst_walk/_1949_
  set_port_budget ddst_ext_ready_o 650 50
  # ddst_ext_valid_i: latest ddst_ext_valid_i from u_dma_rd/g_dst_walks.u_ddst_walk/_3375_
  set_port_budget ddst_ext_valid_i 130 40
  # ddst_req_i: latest ddst_req_i[116] from u_cmd.u_dispatch/_10734_
  set_port_budget ddst_req_i 110 40
  # ddst_req_ready_o: earliest required ddst_req_ready_o at u_cmd.u_dispatch/_21600_
  set_port_budget ddst_req_ready_o 70 0
  # ddst_req_valid_i: latest ddst_req_valid_i from u_cmd.u_dispatch/_10751_
  set_port_budget ddst_req_valid_i 130 50
  # ddst_walk_o: earliest required ddst_walk_o[33] at u_dma_rd/g_dst_walks.u_ddst_walk/_1990_
  set_port_budget ddst_walk_o 760 0
  # ddst_walk_ready_i: latest ddst_walk_ready_i from u_dma_rd/g_dst_walks.u_ddst_walk/_3385_
  set_port_budget ddst_walk_ready_i 560 70
  # ddst_walk_valid_o: earliest required ddst_walk_valid_o at
  # u_dma_rd/g_dst_walks.u_ddst_walk/_2010_
  set_port_budget ddst_walk_valid_o 570 10
  # dout_i: latest dout_i[259] from u_verify/_8537_
  set_port_budget dout_i 380 60
  # dout_ready_o: earliest required dout_ready_o at u_verify/_3220_
  set_port_budget dout_ready_o 250 30
  # dout_valid_i: latest dout_valid_i from u_verify/_7373_
  set_port_budget dout_valid_i 290 70
  # dwr_done_o: earliest required dwr_done_o[37] at u_cmd.u_cpl/_26424_
  set_port_budget dwr_done_o 350 10
  # dwr_done_ready_i: latest dwr_done_ready_i from u_cmd.u_cpl/_29487_
  set_port_budget dwr_done_ready_i 250 100
  # dwr_done_valid_o: earliest required dwr_done_valid_o at u_cmd.u_cpl/_26408_
  set_port_budget dwr_done_valid_o 350 60
  # rec_done_o: earliest required rec_done_o[41] at u_cmd.u_cpl/_15689_
  set_port_budget rec_done_o 1240 50
  # rec_done_ready_i: latest rec_done_ready_i from u_cmd.u_cpl/_29488_
  set_port_budget rec_done_ready_i 250 100
  # rec_done_valid_o: earliest required rec_done_valid_o at u_cmd.u_cpl/_15867_
  set_port_budget rec_done_valid_o 920 20
  # rec_i: latest rec_i[48] from u_cmd.u_cpl/_17639_
  set_port_budget rec_i 750 50
  # rec_ready_o: earliest required rec_ready_o at u_cmd.u_cpl/_28375_
  set_port_budget rec_ready_o 120 10
  # rec_req_i: latest rec_req_i[70] from u_cmd.u_cpl/_14721_
  set_port_budget rec_req_i 110 40
  # rec_req_ready_o: earliest required rec_req_ready_o at u_cmd.u_cpl/_28411_
  set_port_budget rec_req_ready_o 70 0
  # rec_req_valid_i: latest rec_req_valid_i from u_cmd.u_cpl/_14698_
  set_port_budget rec_req_valid_i 120 40
  # rec_valid_i: latest rec_valid_i from u_cmd.u_cpl/_28330_
  set_port_budget rec_valid_i 310 50
  # wr_idle_o: earliest required wr_idle_o at _23_
  set_port_budget wr_idle_o 200 10
  # m_axi_awaddr_o, m_axi_awburst_o, m_axi_awid_o, m_axi_awlen_o, m_axi_awready_i, m_axi_awsize_o,
  # m_axi_awvalid_o, m_axi_bid_i, m_axi_bready_o, m_axi_bresp_i, m_axi_bvalid_i, m_axi_wdata_o,
  # m_axi_wlast_o, m_axi_wready_i, m_axi_wstrb_o, m_axi_wvalid_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # cctx_req_valid_i to cctx_req_ready_o 90 of 2750 ps, cctx_valid_i to cctx_ready_o 350 of 2380 ps,
  # cdst_req_i to cdst_walk_o 21 of 2130 ps, cdst_req_valid_i to cdst_req_ready_o 97 of 2800 ps,
  # cdst_req_valid_i to cdst_walk_valid_o 22 of 2300 ps, cdst_walk_ready_i to cdst_req_ready_o 98 of
  # 2350 ps, cout_valid_i to cout_ready_o 323 of 1980 ps, dctx_req_valid_i to dctx_req_ready_o 90 of
  # 2480 ps, dctx_valid_i to dctx_ready_o 350 of 2680 ps, ddst_req_i to ddst_walk_o 21 of 2130 ps,
  # ddst_req_valid_i to ddst_req_ready_o 90 of 2800 ps, ddst_req_valid_i to ddst_walk_valid_o 22 of
  # 2300 ps, ddst_walk_ready_i to ddst_req_ready_o 91 of 2370 ps, dout_valid_i to dout_ready_o 350
  # of 2460 ps, rec_req_valid_i to rec_req_ready_o 90 of 2810 ps, rec_valid_i to rec_ready_o 350 of
  # 2570 ps
}
dict set budget_sections abz_verify {
  # cdone_o: earliest required cdone_o[252] at u_cmd.u_cpl/gain17460
  set_port_budget cdone_o 430 -40
  # cdone_ready_i: latest cdone_ready_i from u_cmd.u_cpl/_29483_
  set_port_budget cdone_ready_i 250 100
  # cdone_valid_o: earliest required cdone_valid_o at u_cmd.u_cpl/_28366_
  set_port_budget cdone_valid_o 280 -20
  # cjob_i: latest cjob_i[349] from gain131313
  set_port_budget cjob_i 150 40
  # cjob_ready_o: earliest required cjob_ready_o at u_cmd.u_dispatch/_21429_
  set_port_budget cjob_ready_o 70 -10
  # cjob_valid_i: latest cjob_valid_i from u_cmd.u_dispatch/_10776_
  set_port_budget cjob_valid_i 130 40
  # cout_o: earliest required cout_o[10] at u_dma_wr/u_cout/_18001_
  set_port_budget cout_o 1070 10
  # cout_ready_i: latest cout_ready_i from u_dma_wr/u_cout/_24130_
  set_port_budget cout_ready_i 1000 70
  # cout_valid_o: earliest required cout_valid_o at gain46266
  set_port_budget cout_valid_o 850 40
  # ddone_o: earliest required ddone_o[252] at u_cmd.u_cpl/gain77384
  set_port_budget ddone_o 400 -40
  # ddone_ready_i: latest ddone_ready_i from u_cmd.u_cpl/_29486_
  set_port_budget ddone_ready_i 250 100
  # ddone_valid_o: earliest required ddone_valid_o at u_cmd.u_cpl/_28367_
  set_port_budget ddone_valid_o 300 -20
  # def_done_i: latest def_done_i[47] from u_deflate/_10644_
  set_port_budget def_done_i 620 70
  # def_done_ready_o: earliest required def_done_ready_o at u_deflate/_15866_
  set_port_budget def_done_ready_o 290 40
  # def_done_valid_i: latest def_done_valid_i from u_deflate/_15864_
  set_port_budget def_done_valid_i 560 80
  # def_job_o: earliest required def_job_o[237] at u_deflate/gain104863
  set_port_budget def_job_o 600 10
  # def_job_ready_i: latest def_job_ready_i from u_deflate/_15232_
  set_port_budget def_job_ready_i 340 80
  # def_job_valid_o: earliest required def_job_valid_o at u_deflate/_15233_
  set_port_budget def_job_valid_o 470 30
  # def_out_i: latest def_out_i[8] from u_deflate/u_enc/u_pack/u_beat_fifo/_9277_
  set_port_budget def_out_i 130 50
  # def_out_ready_o: earliest required def_out_ready_o at u_deflate/u_enc/u_pack/u_beat_fifo/_4237_
  set_port_budget def_out_ready_o 410 50
  # def_out_valid_i: latest def_out_valid_i from u_deflate/u_enc/u_pack/u_beat_fifo/_4271_
  set_port_budget def_out_valid_i 360 130
  # djob_i: latest djob_i[348] from u_cmd.u_dispatch/_21961_
  set_port_budget djob_i 140 40
  # djob_ready_o: earliest required djob_ready_o at u_cmd.u_dispatch/_21598_
  set_port_budget djob_ready_o 70 -10
  # djob_valid_i: latest djob_valid_i from u_cmd.u_dispatch/_10753_
  set_port_budget djob_valid_i 130 50
  # dout_o: earliest required dout_o[9] at u_dma_wr/g_dout.u_dout/_18018_
  set_port_budget dout_o 1090 10
  # dout_ready_i: latest dout_ready_i from u_dma_wr/g_dout.u_dout/_24015_
  set_port_budget dout_ready_i 970 90
  # dout_valid_o: earliest required dout_valid_o at u_dma_wr/g_dout.u_dout/_12187_
  set_port_budget dout_valid_o 820 30
  # dsrc_i: latest dsrc_i[8] from u_dma_rd/g_dsrc.u_dsrc.u_data/u_pack/out_o[8]$_SDFFE_PP1P_
  set_port_budget dsrc_i 110 40
  # dsrc_ready_o: earliest required dsrc_ready_o at u_dma_rd/g_dsrc.u_dsrc.u_data/_4184_
  set_port_budget dsrc_ready_o 940 30
  # dsrc_valid_i: latest dsrc_valid_i from u_dma_rd/g_dsrc.u_dsrc.u_data/_4222_
  set_port_budget dsrc_valid_i 190 50
  # inf_done_i: latest inf_done_i[251] from u_inflate/_13488_
  set_port_budget inf_done_i 380 50
  # inf_done_ready_o: earliest required inf_done_ready_o at u_inflate/_11922_
  set_port_budget inf_done_ready_o 150 0
  # inf_done_valid_i: latest inf_done_valid_i from u_inflate/_11921_
  set_port_budget inf_done_valid_i 150 40
  # inf_job_o: earliest required inf_job_o[238] at u_inflate/_14523_
  set_port_budget inf_job_o 800 0
  # inf_job_ready_i: latest inf_job_ready_i from u_inflate/_15124_
  set_port_budget inf_job_ready_i 280 100
  # inf_job_valid_o: earliest required inf_job_valid_o at u_inflate/_11931_
  set_port_budget inf_job_valid_o 670 10
  # inf_out_i: latest inf_out_i[259] from u_inflate/_12888_
  set_port_budget inf_out_i 350 50
  # inf_out_ready_o: earliest required inf_out_ready_o at u_inflate/_11979_
  set_port_budget inf_out_ready_o 150 0
  # inf_out_valid_i: latest inf_out_valid_i from u_inflate/_23701_
  set_port_budget inf_out_valid_i 160 50
  # inf_src_o: earliest required inf_src_o[10] at u_inflate/u_dec/u_src/_6641_
  set_port_budget inf_src_o 470 10
  # inf_src_ready_i: latest inf_src_ready_i from u_inflate/u_dec/u_src/_6848_
  set_port_budget inf_src_ready_i 310 50
  # inf_src_valid_o: earliest required inf_src_valid_o at u_inflate/u_dec/u_src/_3529_
  set_port_budget inf_src_valid_o 440 60
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # cjob_i to def_job_o 21 of 2250 ps, cjob_valid_i to def_job_valid_o 22 of 2400 ps, cout_ready_i
  # to def_out_ready_o 23 of 1590 ps, ddone_ready_i to inf_done_ready_o 24 of 2600 ps, def_done_i to
  # cdone_o 409 of 1950 ps, def_done_i to cdone_valid_o 243 of 2100 ps, def_done_i to
  # def_done_ready_o 360 of 2090 ps, def_job_ready_i to cjob_ready_o 23 of 2590 ps, def_out_i to
  # cout_o 21 of 1800 ps, def_out_valid_i to cout_valid_o 27 of 1790 ps, djob_i to inf_job_o 23 of
  # 2060 ps, djob_valid_i to djob_ready_o 136 of 2800 ps, djob_valid_i to inf_job_o 188 of 2070 ps,
  # djob_valid_i to inf_job_valid_o 30 of 2200 ps, dout_ready_i to inf_out_ready_o 27 of 1880 ps,
  # dsrc_i to inf_src_o 55 of 2420 ps, dsrc_valid_i to inf_src_valid_o 84 of 2370 ps, inf_done_i to
  # ddone_o 21 of 2220 ps, inf_done_valid_i to ddone_valid_o 23 of 2550 ps, inf_job_ready_i to
  # djob_ready_o 25 of 2650 ps, inf_out_i to dout_o 21 of 1560 ps, inf_out_valid_i to dout_valid_o
  # 23 of 2020 ps, inf_src_ready_i to dsrc_ready_o 27 of 1750 ps
}
dict set budget_sections abz_integrity {
  # corr_cnt_o: earliest required corr_cnt_o[14] at u_cmd.u_regs/_16208_
  set_port_budget corr_cnt_o 350 20
  # evt_i: latest evt_i[6] from u_deflate/u_tok_buf/_6735_
  set_port_budget evt_i 1220 40
  # inj_arm_i: latest inj_arm_i[5] from u_cmd.u_regs/_19022_
  set_port_budget inj_arm_i 110 40
  # inj_dual_i: latest inj_dual_i from u_cmd.u_regs/_09635_
  set_port_budget inj_dual_i 120 40
  # inj_o: earliest required inj_o[11] at _24_
  set_port_budget inj_o 170 0
  # uncorr_cnt_o: earliest required uncorr_cnt_o[60] at u_cmd.u_regs/_14966_
  set_port_budget uncorr_cnt_o 300 30
}

# The engine run flattens the context client into the write engine. Its ports other than req_i
# are wired straight to its channel u_chan, so they take the figures of the two channels
# (u_dma_wr/g_cctx.u_cctx.u_chan and u_dma_wr/g_dctx.u_dctx.u_chan), and req_i takes those of
# cctx_req_i and dctx_req_i at the write engine, which drive it without logic between.
dict set budget_sections abz_dma_wr_ctx {
  # aw_drop_o: earliest required aw_drop_o at u_dma_wr/gain79365
  set_port_budget aw_drop_o 1050 30
  # aw_gnt_i: latest aw_gnt_i from u_dma_wr/u_arb/_337_
  set_port_budget aw_gnt_i 1480 100
  # aw_o: earliest required aw_o[1] at u_dma_wr/_15533_
  set_port_budget aw_o 290 20
  # aw_req_o: earliest required aw_req_o at u_dma_wr/_15599_
  set_port_budget aw_req_o 960 60
  # b_err_i: latest b_err_i from u_dma_wr/gain143251
  set_port_budget b_err_i 1090 130
  # b_valid_i: latest b_valid_i from u_dma_wr/_14554_
  set_port_budget b_valid_i 1120 60
  # done_o: earliest required done_o[32] at u_cmd.u_cpl/_29322_
  set_port_budget done_o 370 20
  # done_ready_i: latest done_ready_i from u_cmd.u_cpl/_29485_
  set_port_budget done_ready_i 250 90
  # done_valid_o: earliest required done_valid_o at u_cmd.u_cpl/_28942_
  set_port_budget done_valid_o 320 30
  # idle_o: earliest required idle_o at u_dma_wr/_15596_
  set_port_budget idle_o 300 20
  # in_i: latest in_i[269] from u_inflate/u_copy/u_save/_12179_
  set_port_budget in_i 380 40
  # in_ready_o: earliest required in_ready_o at u_deflate/u_lz_match/u_save/_14238_
  set_port_budget in_ready_o 500 0
  # in_valid_i: latest in_valid_i from u_inflate/u_copy/u_save/_22863_
  set_port_budget in_valid_i 160 40
  # req_i: latest cctx_req_i[9] of the write engine from u_deflate/u_lz_match/u_save/_12985_
  set_port_budget req_i 190 40
  # req_ready_o: earliest required req_ready_o at gain89023
  set_port_budget req_ready_o 320 10
  # req_valid_i: latest req_valid_i from u_inflate/u_copy/u_save/_12074_
  set_port_budget req_valid_i 200 40
  # w_o: earliest required w_o[38] at u_dma_wr/_11477_
  set_port_budget w_o 270 20
  # w_ready_i: latest w_ready_i from u_dma_wr/_14547_
  set_port_budget w_ready_i 550 80
  # w_valid_o: earliest required w_valid_o at u_dma_wr/_08237_
  set_port_budget w_valid_o 520 60
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # in_valid_i to in_ready_o 350 of 2340 ps, req_valid_i to req_ready_o 90 of 2480 ps
}

# Take the section of the block at its parameters, or else the section of its module
foreach key [list $variant $design] {
  if {[dict exists $budget_sections $key]} {
    eval [dict get $budget_sections $key]
    break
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
