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
# abz_cksum: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_cksum {108 64}
# abz_cmd_cpl: make pnr-latency at 84cc615
dict set insertion_delay abz_cmd_cpl {356 246}
# abz_cmd_fetch: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_cmd_fetch {224 131}
# abz_cmd_queue: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_cmd_queue {121 60}
# abz_enc_ctrl: make pnr-latency LATENCY_STAGE=6_final at 3bdebdf
dict set insertion_delay abz_enc_ctrl {180 102}
# abz_enc_pack: make pnr-latency LATENCY_STAGE=6_final at a935023
dict set insertion_delay abz_enc_pack {224 131}
# abz_huff_hdr: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_huff_hdr {126 71}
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
# abz_integrity: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_integrity {119 61}
# abz_lz_hash: make pnr-latency LATENCY_STAGE=6_final at aa55175
dict set insertion_delay abz_lz_hash {113 69}
# abz_lz_outq: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_lz_outq {176 103}
# abz_lz_save_sum: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_lz_save_sum {122 68}
# abz_lz_select: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_lz_select {135 69}
# abz_lz_table at TableRows 128 TableBanks 4: make pnr-latency at 7dde25e
dict set insertion_delay {abz_lz_table TableRows 128 TableBanks 4} {293 194}
# abz_lz_unpack: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay abz_lz_unpack {138 79}
# abz_lz_window_lane: make pnr-latency at 27e96e0
dict set insertion_delay abz_lz_window_lane {510 372}
# abz_ram_1r1w at Width 19 Depth 512: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay {abz_ram_1r1w Width 19 Depth 512} {115 71}
# abz_ram_1r1w at Width 64 Depth 128: make pnr-latency LATENCY_STAGE=6_final at 9431797
dict set insertion_delay {abz_ram_1r1w Width 64 Depth 128} {98 56}
# abz_rr_arb at N 8: make pnr-latency LATENCY_STAGE=6_final at 9431797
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
# netlist of the whole-engine run at 0a612ca (make synth-budgets). An input delay is the latest
# arrival at WC and the earliest at BC where the group is driven outside the block. An output
# delay leaves the earliest setup required time at WC and the latest hold required time of either
# corner. Each is rounded to 10 ps against the block. A port not named keeps the default budget.
# rst_ni is budgeted like any other input, from the buffered reset tree of the engine, so the
# recovery and removal checks of a block see the arrival of its reset.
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
  # beat_o: earliest required beat_o[9] at u_verify/gain150196
  set_port_budget beat_o 1430 20
  # beat_ready_i: latest beat_ready_i from u_verify/_7342_
  set_port_budget beat_ready_i 1140 80
  # beat_valid_o: earliest required beat_valid_o at gain94994
  set_port_budget beat_valid_o 1080 40
  # done_count_o: earliest required done_count_o[2] at u_deflate/u_enc/_21810_
  set_port_budget done_count_o 1180 60
  # done_o: earliest required done_o[262] at u_verify/gain78784
  set_port_budget done_o 880 -10
  # done_ready_i: latest done_ready_i from u_deflate/_16393_
  set_port_budget done_ready_i 860 80
  # done_valid_o: earliest required done_valid_o at u_deflate/_16392_
  set_port_budget done_valid_o 690 30
  # flush_i: latest flush_i[169] from u_deflate/u_enc/_14380_
  set_port_budget flush_i 430 70
  # flush_ready_o: earliest required flush_ready_o at u_deflate/u_enc/gain78943
  set_port_budget flush_ready_o 330 10
  # in_i: latest in_i[5] from u_deflate/u_enc/gain161278
  set_port_budget in_i 140 40
  # in_valid_i: latest in_valid_i from u_deflate/u_enc/u_pipe/_66026_
  set_port_budget in_valid_i 120 40
  # out_count_o: earliest required out_count_o[3] at u_deflate/u_enc/_21825_
  set_port_budget out_count_o 1270 70
  # rst_ni: latest rst_ni from u_deflate/gain123665
  set_port_budget rst_ni 380 120
  # flush_valid_i meets only engine ports or constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # in_i to flush_ready_o 314 of 2530 ps, in_valid_i to flush_ready_o 301 of 2550 ps
}
dict set budget_sections abz_enc_ctrl {
  # bank_info_i: latest bank_info_i[204] from u_deflate/u_enc/bank_info_q[204]$_DFFE_PP_
  set_port_budget bank_info_i 110 40
  # cb_full_i: latest cb_full_i[0] from u_deflate/u_enc/_13822_
  set_port_budget cb_full_i 160 50
  # dict_i: latest dict_i[33] from u_deflate/u_dict_fifo/_09240_
  set_port_budget dict_i 520 70
  # dict_ready_o: earliest required dict_ready_o at u_deflate/gain68126
  set_port_budget dict_ready_o 970 20
  # dict_valid_i: latest dict_valid_i from u_deflate/u_dict_fifo/_10181_
  set_port_budget dict_valid_i 230 60
  # eob_code_i: latest eob_code_i[37] from u_deflate/u_enc/_11319_
  set_port_budget eob_code_i 120 40
  # flush_o: earliest required flush_o[161] at u_deflate/u_enc/_20601_
  set_port_budget flush_o 90 10
  # flush_push_o: earliest required flush_push_o at u_deflate/u_enc/_14267_
  set_port_budget flush_push_o 390 10
  # flush_room_i: latest flush_room_i from u_deflate/u_enc/_21818_
  set_port_budget flush_room_i 340 60
  # hdr_rd_addr_o: earliest required hdr_rd_addr_o[5] at u_deflate/u_enc/gain150485
  set_port_budget hdr_rd_addr_o 100 -40
  # hdr_rd_en_o: earliest required hdr_rd_en_o at u_deflate/u_enc/gain25218
  set_port_budget hdr_rd_en_o 140 -40
  # issue_o: earliest required issue_o at u_deflate/u_enc/gain22848
  set_port_budget issue_o 270 0
  # issue_ok_i: latest issue_ok_i from u_deflate/u_enc/_21837_
  set_port_budget issue_ok_i 350 80
  # item_o: earliest required item_o[59] at u_deflate/u_enc/u_pipe/_37346_
  set_port_budget item_o 740 0
  # item_valid_o: earliest required item_valid_o at u_deflate/u_enc/u_pipe/_33026_
  set_port_budget item_valid_o 330 -20
  # match_free_ptr_o: earliest required match_free_ptr_o[13] at
  # u_deflate/u_tok_buf/match_free_q[13]$_DFF_PN0_
  set_port_budget match_free_ptr_o 50 -20
  # match_rd_addr_o: earliest required match_rd_addr_o[9] at
  # u_deflate/u_tok_buf/u_match_ring.u_ram/_38037_
  set_port_budget match_rd_addr_o 380 -10
  # match_rd_data_i: latest match_rd_data_i[1] from u_deflate/u_tok_buf/u_match_ring.u_dec/_1180_
  set_port_budget match_rd_data_i 1240 80
  # match_rd_en_o: earliest required match_rd_en_o at u_deflate/gain42113
  set_port_budget match_rd_en_o 330 0
  # match_rd_uncorr_i: latest match_rd_uncorr_i from u_deflate/u_tok_buf/_6714_
  set_port_budget match_rd_uncorr_i 1210 50
  # raw_free_ptr_o: earliest required raw_free_ptr_o[10] at
  # u_deflate/u_tok_buf/raw_free_q[10]$_DFF_PN0_
  set_port_budget raw_free_ptr_o 50 -20
  # raw_rd_addr_o: earliest required raw_rd_addr_o[10] at
  # u_deflate/u_tok_buf/u_raw_ring.u_ram/_31406_
  set_port_budget raw_rd_addr_o 370 -20
  # raw_rd_en_o: earliest required raw_rd_en_o at u_deflate/u_tok_buf/u_raw_ring.u_ram/_31407_
  set_port_budget raw_rd_en_o 290 -20
  # release_bank_o: earliest required release_bank_o at u_deflate/u_enc/gain116263
  set_port_budget release_bank_o 170 -10
  # release_valid_o: earliest required release_valid_o at u_deflate/u_enc/gain105807
  set_port_budget release_valid_o 260 0
  # rst_ni: latest rst_ni from u_deflate/u_enc/gain126965
  set_port_budget rst_ni 340 120
  # sum_i: latest sum_i[94] from u_deflate/_09543_
  set_port_budget sum_i 450 80
  # sum_ready_o: earliest required sum_ready_o at u_deflate/_08310_
  set_port_budget sum_ready_o 170 10
  # sum_valid_i: latest sum_valid_i from u_deflate/_08484_
  set_port_budget sum_valid_i 210 60
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # dict_i to flush_o 869 of 2390 ps, dict_valid_i to dict_ready_o 80 of 1800 ps, dict_valid_i to
  # flush_push_o 105 of 2380 ps, dict_valid_i to hdr_rd_en_o 299 of 2630 ps, dict_valid_i to issue_o
  # 366 of 2500 ps, dict_valid_i to sum_ready_o 105 of 2600 ps, flush_room_i to dict_ready_o 82 of
  # 1690 ps, flush_room_i to flush_push_o 107 of 2270 ps, flush_room_i to hdr_rd_en_o 263 of 2520
  # ps, flush_room_i to issue_o 331 of 2390 ps, flush_room_i to sum_ready_o 107 of 2490 ps,
  # issue_ok_i to dict_ready_o 78 of 1680 ps, issue_ok_i to flush_push_o 103 of 2260 ps, issue_ok_i
  # to hdr_rd_en_o 261 of 2510 ps, issue_ok_i to issue_o 328 of 2380 ps, issue_ok_i to raw_rd_en_o
  # 378 of 2360 ps, issue_ok_i to sum_ready_o 103 of 2480 ps, sum_i to flush_o 869 of 2460 ps,
  # sum_valid_i to dict_ready_o 81 of 1820 ps, sum_valid_i to flush_push_o 107 of 2400 ps,
  # sum_valid_i to hdr_rd_en_o 300 of 2650 ps, sum_valid_i to issue_o 367 of 2520 ps, sum_valid_i to
  # sum_ready_o 107 of 2620 ps
}
dict set budget_sections abz_enc_pipe {
  # dist_i: latest dist_i[567] from u_deflate/u_enc/_11905_
  set_port_budget dist_i 120 40
  # hdr_rd_data_i: latest hdr_rd_data_i[62] from u_deflate/u_enc/g_hdr[0].u_hdr_words/_158_
  set_port_budget hdr_rd_data_i 260 60
  # item_i: latest item_i[187] from u_deflate/u_enc/u_ctrl/_7845_
  set_port_budget item_i 180 40
  # item_valid_i: latest item_valid_i from u_deflate/u_enc/u_ctrl/_3918_
  set_port_budget item_valid_i 120 40
  # lane_rd_addr_o: earliest required lane_rd_addr_o[70] at u_deflate/u_enc/gain161109
  set_port_budget lane_rd_addr_o 190 -30
  # lane_rd_data_i: latest lane_rd_data_i[72] from u_deflate/u_enc/g_lane[3].u_lit_table/_341_
  set_port_budget lane_rd_data_i 340 60
  # lane_rd_en_o: earliest required lane_rd_en_o[7] at u_deflate/u_enc/g_lane[7].u_lit_table/_378_
  set_port_budget lane_rd_en_o 170 -20
  # ll_hi_i: latest ll_hi_i[811] from u_deflate/u_enc/_12702_
  set_port_budget ll_hi_i 120 40
  # pack_o: earliest required pack_o[272] at u_deflate/u_enc/gain161282
  set_port_budget pack_o 1060 10
  # pack_valid_o: earliest required pack_valid_o at u_deflate/u_enc/u_pack/_07104_
  set_port_budget pack_valid_o 730 10
  # raw_rd_data_i: latest raw_rd_data_i[113] from u_deflate/u_tok_buf/u_raw_ring.u_dec/_1797_
  set_port_budget raw_rd_data_i 1130 90
  # raw_rd_uncorr_i: latest raw_rd_uncorr_i from u_deflate/u_tok_buf/_6721_
  set_port_budget raw_rd_uncorr_i 1120 60
  # rst_ni: latest rst_ni from u_deflate/gain123665
  set_port_budget rst_ni 380 160
}
dict set budget_sections {abz_ram_1r1w Width 64 Depth 128} {
  # rd_addr_i: latest rd_addr_i[6] from u_deflate/u_enc/gain105797
  set_port_budget rd_addr_i 340 60
  # rd_data_o: earliest required rd_data_o[47] at u_deflate/u_enc/u_pipe/_35389_
  set_port_budget rd_data_o 90 10
  # rd_en_i: latest rd_en_i from u_deflate/u_enc/gain25217
  set_port_budget rd_en_i 1140 110
  # rst_ni: latest rst_ni from u_deflate/u_enc/gain123538
  set_port_budget rst_ni 380 160
  # wr_addr_i: latest wr_addr_i[0] from u_deflate/u_enc/gain73656
  set_port_budget wr_addr_i 570 100
  # wr_data_i: latest wr_data_i[14] from u_deflate/u_enc/gain73556
  set_port_budget wr_data_i 580 70
  # wr_en_i: latest wr_en_i from u_deflate/u_enc/_21805_
  set_port_budget wr_en_i 540 80
}
dict set budget_sections {abz_ram_1r1w Width 19 Depth 512} {
  # rd_addr_i: latest rd_addr_i[8] from u_deflate/u_enc/u_pipe/_66032_
  set_port_budget rd_addr_i 180 50
  # rd_data_o: earliest required rd_data_o[17] at u_deflate/u_enc/u_pipe/_48582_
  set_port_budget rd_data_o 370 20
  # rd_en_i: latest rd_en_i from u_deflate/u_enc/u_pipe/_64314_
  set_port_budget rd_en_i 370 50
  # rst_ni: latest rst_ni from u_deflate/u_enc/gain123538
  set_port_budget rst_ni 380 160
  # wr_addr_i: latest wr_addr_i[1] from u_deflate/u_enc/gain73673
  set_port_budget wr_addr_i 570 80
  # wr_data_i: latest wr_data_i[14] from u_deflate/u_enc/gain73573
  set_port_budget wr_data_i 580 90
  # wr_en_i: latest wr_en_i from u_deflate/u_enc/gain68224
  set_port_budget wr_en_i 600 100
}
dict set budget_sections abz_inf_copy {
  # chunk_o: earliest required chunk_o[172] at u_inflate/gain151679
  set_port_budget chunk_o 960 0
  # chunk_ready_i: latest chunk_ready_i from u_inflate/_23609_
  set_port_budget chunk_ready_i 570 60
  # chunk_valid_o: earliest required chunk_valid_o at u_inflate/_11969_
  set_port_budget chunk_valid_o 850 30
  # ctx_addr_i: latest ctx_addr_i[63] from u_inflate/_12449_
  set_port_budget ctx_addr_i 830 70
  # ctx_o: earliest required ctx_o[10] at u_dma_wr/g_dctx.u_dctx.u_chan/_17902_
  set_port_budget ctx_o 1200 0
  # ctx_ready_i: latest ctx_ready_i from u_dma_wr/g_dctx.u_dctx.u_chan/_23996_
  set_port_budget ctx_ready_i 1170 70
  # ctx_req_o: earliest required ctx_req_o[8] at u_dma_wr/_14523_
  set_port_budget ctx_req_o 1010 0
  # ctx_req_ready_i: latest ctx_req_ready_i from gain98886
  set_port_budget ctx_req_ready_i 300 80
  # ctx_req_valid_o: earliest required ctx_req_valid_o at u_dma_wr/g_dctx.u_dctx.u_chan/_18448_
  set_port_budget ctx_req_valid_o 380 10
  # ctx_valid_o: earliest required ctx_valid_o at u_dma_wr/g_dctx.u_dctx.u_chan/_17985_
  set_port_budget ctx_valid_o 860 40
  # dict_i: latest dict_i[12] from gain154055
  set_port_budget dict_i 140 40
  # dict_ready_o: earliest required dict_ready_o at u_dma_rd/g_dsrc.u_ddict/_6309_
  set_port_budget dict_ready_o 750 10
  # dict_valid_i: latest dict_valid_i from u_dma_rd/g_dsrc.u_ddict/_7281_
  set_port_budget dict_valid_i 190 50
  # drained_i: latest drained_i from u_inflate/gain151885
  set_port_budget drained_i 130 50
  # hist_ecc_evt_o: earliest required hist_ecc_evt_o[1] at u_integrity/_1362_
  set_port_budget hist_ecc_evt_o 260 10
  # hist_ecc_inj_i: latest hist_ecc_inj_i[0] from u_integrity/_1867_
  set_port_budget hist_ecc_inj_i 110 40
  # rst_ni: latest rst_ni from u_inflate/gain126485
  set_port_budget rst_ni 340 100
  # tok_i: latest tok_i[93] from u_inflate/u_dec/u_tok_fifo/_3763_
  set_port_budget tok_i 440 60
  # tok_ready_o: earliest required tok_ready_o at u_inflate/u_dec/u_tok_fifo/_4894_
  set_port_budget tok_ready_o 250 30
  # tok_valid_i: latest tok_valid_i from u_inflate/u_dec/u_tok_fifo/_7088_
  set_port_budget tok_valid_i 210 80
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # dict_i to dict_ready_o 286 of 2110 ps, tok_i to tok_ready_o 551 of 2310 ps
}
dict set budget_sections abz_inf_save {
  # addr_i: latest addr_i[63] from u_inflate/_12449_
  set_port_budget addr_i 830 70
  # adler32_o: earliest required adler32_o[31] at u_inflate/u_copy/_28975_
  set_port_budget adler32_o 70 0
  # busy_o: earliest required busy_o at u_inflate/u_copy/gain87131
  set_port_budget busy_o 530 20
  # ctx_o: earliest required ctx_o[10] at u_dma_wr/g_dctx.u_dctx.u_chan/_17902_
  set_port_budget ctx_o 1200 0
  # ctx_ready_i: latest ctx_ready_i from u_dma_wr/g_dctx.u_dctx.u_chan/_23996_
  set_port_budget ctx_ready_i 1170 70
  # ctx_req_o: earliest required ctx_req_o[8] at u_dma_wr/_14523_
  set_port_budget ctx_req_o 1010 0
  # ctx_req_ready_i: latest ctx_req_ready_i from gain98886
  set_port_budget ctx_req_ready_i 300 80
  # ctx_req_valid_o: earliest required ctx_req_valid_o at u_dma_wr/g_dctx.u_dctx.u_chan/_18448_
  set_port_budget ctx_req_valid_o 380 10
  # ctx_valid_o: earliest required ctx_valid_o at u_dma_wr/g_dctx.u_dctx.u_chan/_17985_
  set_port_budget ctx_valid_o 860 40
  # done_o: earliest required done_o at u_inflate/u_copy/_23100_
  set_port_budget done_o 180 20
  # ecc_evt_o: earliest required ecc_evt_o[0] at u_inflate/u_copy/_15737_
  set_port_budget ecc_evt_o 70 0
  # end_i: latest end_i[2] from u_inflate/u_copy/gain97878
  set_port_budget end_i 310 40
  # len_i: latest len_i[14] from u_inflate/u_copy/_21837_
  set_port_budget len_i 560 60
  # rd_active_o: earliest required rd_active_o at u_inflate/u_copy/_15618_
  set_port_budget rd_active_o 400 20
  # rd_corrected_i: latest rd_corrected_i[1] from u_inflate/u_copy/_29435_
  set_port_budget rd_corrected_i 850 50
  # rd_data_i: latest rd_data_i[29] from u_inflate/u_copy/gen_hist[0].u_ram.u_dec/_524_
  set_port_budget rd_data_i 1020 70
  # rd_row_o: earliest required rd_row_o[10] at u_inflate/u_copy/_15705_
  set_port_budget rd_row_o 340 10
  # rd_uncorrectable_i: latest rd_uncorrectable_i[1] from u_inflate/u_copy/_15364_
  set_port_budget rd_uncorrectable_i 940 60
  # rst_ni: latest rst_ni from u_inflate/u_copy/gain126420
  set_port_budget rst_ni 340 100
  # start_i: latest start_i from u_inflate/u_copy/gain64988
  set_port_budget start_i 470 100
  # tag_i: latest tag_i[3] from u_inflate/u_copy/_15127_
  set_port_budget tag_i 120 40
  # tail_i: latest tail_i[55] from u_inflate/u_copy/_15254_
  set_port_budget tail_i 130 40
  # uncorrectable_o: earliest required uncorrectable_o at u_inflate/u_copy/_20278_
  set_port_budget uncorrectable_o 250 60
}
dict set budget_sections abz_inf_src {
  # avail_o: earliest required avail_o[0] at u_inflate/u_dec/_13794_
  set_port_budget avail_o 530 50
  # bytes_o: earliest required bytes_o[1] at u_inflate/u_dec/_09671_
  set_port_budget bytes_o 900 90
  # err_o: earliest required err_o[7] at u_inflate/u_dec/_14711_
  set_port_budget err_o 350 0
  # exhausted_o: earliest required exhausted_o at u_inflate/u_dec/gain86575
  set_port_budget exhausted_o 1070 40
  # rst_ni: latest rst_ni from u_inflate/u_dec/gain126767
  set_port_budget rst_ni 340 100
  # src_i: latest src_i[132] from u_verify/_3635_
  set_port_budget src_i 490 60
  # src_ready_o: earliest required src_ready_o at u_verify/_7361_
  set_port_budget src_ready_o 970 10
  # src_valid_i: latest src_valid_i from u_verify/_7357_
  set_port_budget src_valid_i 280 60
  # start_i: latest start_i from u_inflate/u_dec/gain21014
  set_port_budget start_i 1030 170
  # take_i: latest take_i from u_inflate/u_dec/_16624_
  set_port_budget take_i 330 90
  # total_o: earliest required total_o[4] at u_inflate/u_dec/_14104_
  set_port_budget total_o 200 40
}
dict set budget_sections abz_inf_frame {
  # abort_i: latest abort_i from u_inflate/u_dec/_16465_
  set_port_budget abort_i 1010 90
  # bits_i: latest bits_i[14] from u_inflate/u_dec/gain118249
  set_port_budget bits_i 300 50
  # consume_o: earliest required consume_o[4] at u_inflate/u_dec/_10404_
  set_port_budget consume_o 680 30
  # dict_i: latest dict_i from u_inflate/u_dec/_08412_
  set_port_budget dict_i 110 40
  # dictid_o: earliest required dictid_o[2] at u_inflate/u_dec/_15946_
  set_port_budget dictid_o 250 30
  # done_o: earliest required done_o at u_inflate/u_dec/_09472_
  set_port_budget done_o 510 30
  # err_o: earliest required err_o[0] at u_inflate/u_dec/_09358_
  set_port_budget err_o 650 20
  # fdict_o: earliest required fdict_o at u_inflate/u_dec/_15519_
  set_port_budget fdict_o 150 30
  # framing_i: latest framing_i[0] from u_inflate/u_dec/_14695_
  set_port_budget framing_i 720 80
  # nbits_i: latest nbits_i[4] from u_inflate/u_dec/gain87085
  set_port_budget nbits_i 420 100
  # rst_ni: latest rst_ni from u_inflate/u_dec/gain126578
  set_port_budget rst_ni 340 120
  # start_i: latest start_i from u_inflate/u_dec/gain21014
  set_port_budget start_i 1030 170
  # wait_o: earliest required wait_o at u_inflate/u_dec/_09457_
  set_port_budget wait_o 290 20
  # busy_o meets only engine ports or constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # bits_i to done_o 521 of 2190 ps, bits_i to err_o 564 of 2050 ps, nbits_i to consume_o 461 of
  # 1900 ps, nbits_i to err_o 331 of 1930 ps, nbits_i to wait_o 468 of 2290 ps
}
dict set budget_sections abz_inf_hdr {
  # abort_i: latest abort_i from u_inflate/u_dec/_16467_
  set_port_budget abort_i 1310 60
  # bits_i: latest bits_i[14] from u_inflate/u_dec/gain118249
  set_port_budget bits_i 300 40
  # clear_o: earliest required clear_o at u_inflate/u_dec/gain51308
  set_port_budget clear_o 380 20
  # consume_o: earliest required consume_o[0] at u_inflate/u_dec/_09447_
  set_port_budget consume_o 840 40
  # d_cnt_o: earliest required d_cnt_o[10] at u_inflate/u_dec/u_dtab/_19322_
  set_port_budget d_cnt_o 760 50
  # d_len_o: earliest required d_len_o[77] at u_inflate/u_dec/u_dtab/_18609_
  set_port_budget d_len_o 800 110
  # done_o: earliest required done_o at u_inflate/u_dec/_09524_
  set_port_budget done_o 480 30
  # err_o: earliest required err_o[0] at u_inflate/u_dec/_09382_
  set_port_budget err_o 620 40
  # exhausted_i: latest exhausted_i from u_inflate/u_dec/gain86575
  set_port_budget exhausted_i 360 70
  # fixed_i: latest fixed_i from u_inflate/u_dec/_08596_
  set_port_budget fixed_i 390 50
  # ll_cnt_o: earliest required ll_cnt_o[82] at u_inflate/u_dec/u_tab/_108362_
  set_port_budget ll_cnt_o 1810 50
  # ll_known_o: earliest required ll_known_o at u_inflate/u_dec/_16096_
  set_port_budget ll_known_o 1980 20
  # ll_len_o: earliest required ll_len_o[1024] at u_inflate/u_dec/_09369_
  set_port_budget ll_len_o 620 40
  # nbits_i: latest nbits_i[4] from u_inflate/u_dec/gain87085
  set_port_budget nbits_i 420 100
  # nlen_o: earliest required nlen_o[8] at u_inflate/u_dec/_16618_
  set_port_budget nlen_o 130 10
  # rst_ni: latest rst_ni from u_inflate/u_dec/gain126727
  set_port_budget rst_ni 340 100
  # stall_o: earliest required stall_o at u_inflate/u_dec/_09395_
  set_port_budget stall_o 330 30
  # start_i: latest start_i from u_inflate/u_dec/_09494_
  set_port_budget start_i 390 70
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # bits_i to err_o 179 of 2080 ps, nbits_i to clear_o 315 of 2200 ps, nbits_i to consume_o 505 of
  # 1740 ps, nbits_i to err_o 325 of 1960 ps, nbits_i to stall_o 618 of 2250 ps
}
dict set budget_sections abz_inf_cl {
  # bits_i: latest bits_i[47] from u_inflate/u_dec/u_hdr/_5006_
  set_port_budget bits_i 680 90
  # build_i: latest build_i from u_inflate/u_dec/u_hdr/_4377_
  set_port_budget build_i 110 40
  # count_o: earliest required count_o[31] at u_inflate/u_dec/u_hdr/pend_count_q[31]$_DFF_PN0_
  set_port_budget count_o 40 -20
  # end_o: earliest required end_o[6] at u_inflate/u_dec/u_hdr/pend_end_q[6]$_DFF_PN0_
  set_port_budget end_o 40 -20
  # err_o: earliest required err_o[0] at u_inflate/u_dec/u_hdr/_3968_
  set_port_budget err_o 1050 40
  # lens_i: latest lens_i[40] from u_inflate/u_dec/u_hdr/_3044_
  set_port_budget lens_i 130 40
  # rst_ni: latest rst_ni from u_inflate/u_dec/u_hdr/gain126621
  set_port_budget rst_ni 340 100
  # sym_o: earliest required sym_o[4] at u_inflate/u_dec/u_hdr/pend_sym_q[4]$_DFF_PN0_
  set_port_budget sym_o 40 -20
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # bits_i to count_o 1838 of 2280 ps, bits_i to end_o 1827 of 2280 ps, bits_i to sym_o 1861 of 2280
  # ps
}
dict set budget_sections abz_inf_lens {
  # clear_i: latest clear_i from u_inflate/u_dec/gain51308
  set_port_budget clear_i 700 100
  # d_cnt_o: earliest required d_cnt_o[10] at u_inflate/u_dec/u_dtab/_19322_
  set_port_budget d_cnt_o 760 50
  # d_len_o: earliest required d_len_o[77] at u_inflate/u_dec/u_dtab/_18609_
  set_port_budget d_len_o 800 110
  # fixed_i: latest fixed_i from u_inflate/u_dec/_08596_
  set_port_budget fixed_i 390 50
  # ll_cnt_o: earliest required ll_cnt_o[82] at u_inflate/u_dec/u_tab/_108362_
  set_port_budget ll_cnt_o 1810 50
  # ll_len_o: earliest required ll_len_o[1024] at u_inflate/u_dec/_09369_
  set_port_budget ll_len_o 620 40
  # nlen_i: latest nlen_i[8] from u_inflate/u_dec/u_hdr/gain117820
  set_port_budget nlen_i 200 50
  # rst_ni: latest rst_ni from u_inflate/u_dec/gain126727
  set_port_budget rst_ni 340 100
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
  # counts_i: latest counts_i[107] from u_inflate/u_dec/u_hdr/u_lens/_52341_
  set_port_budget counts_i 150 40
  # done_o: earliest required done_o at u_inflate/u_dec/_09365_
  set_port_budget done_o 530 40
  # err_o: earliest required err_o[0] at u_inflate/u_dec/_09366_
  set_port_budget err_o 720 40
  # lens_i: latest lens_i[1147] from u_inflate/u_dec/u_hdr/u_lens/_54932_
  set_port_budget lens_i 150 40
  # nsyms_i: latest nsyms_i[8] from u_inflate/u_dec/_16619_
  set_port_budget nsyms_i 260 60
  # par_inj_i: latest par_inj_i from _24_
  set_port_budget par_inj_i 130 50
  # rd_addr_i: latest rd_addr_i[8] from u_inflate/u_dec/gain218
  set_port_budget rd_addr_i 2220 60
  # rd_en_i: latest rd_en_i from u_inflate/u_dec/_16616_
  set_port_budget rd_en_i 280 80
  # rd_entry_o: earliest required rd_entry_o[12] at u_inflate/u_dec/_08630_
  set_port_budget rd_entry_o 1100 10
  # rd_par_err_o: earliest required rd_par_err_o at u_inflate/u_dec/_08707_
  set_port_budget rd_par_err_o 650 20
  # rst_ni: latest rst_ni from gain127320
  set_port_budget rst_ni 340 120
  # start_i: latest start_i from u_inflate/u_dec/_16098_
  set_port_budget start_i 470 60
}
dict set budget_sections abz_inf_dtab {
  # counts_i: latest counts_i[88] from u_inflate/u_dec/u_hdr/u_lens/_33762_
  set_port_budget counts_i 140 40
  # done_o: earliest required done_o at u_inflate/u_dec/_09365_
  set_port_budget done_o 530 70
  # err_o: earliest required err_o[1] at u_inflate/u_dec/_09371_
  set_port_budget err_o 710 30
  # len_o: earliest required len_o[44] at u_inflate/u_dec/_16300_
  set_port_budget len_o 540 70
  # lens_i: latest lens_i[126] from u_inflate/u_dec/u_hdr/u_lens/_54927_
  set_port_budget lens_i 150 40
  # ok_o: earliest required ok_o[19] at u_inflate/u_dec/_08692_
  set_port_budget ok_o 650 80
  # rank_o: earliest required rank_o[71] at u_inflate/u_dec/gain34148
  set_port_budget rank_o 1370 40
  # rst_ni: latest rst_ni from u_inflate/u_dec/gain126578
  set_port_budget rst_ni 340 100
  # start_i: latest start_i from u_inflate/u_dec/_16620_
  set_port_budget start_i 1380 70
  # step_o: earliest required step_o[98] at u_inflate/u_dec/_08840_
  set_port_budget step_o 1010 50
  # value_bits_i: latest value_bits_i[10] from u_inflate/u_dec/_14373_
  set_port_budget value_bits_i 550 70
  # value_o: earliest required value_o[1] at u_inflate/u_dec/_14038_
  set_port_budget value_o 160 40
  # value_rank_i: latest value_rank_i[4] from u_inflate/u_dec/_08407_
  set_port_budget value_rank_i 130 40
  # window_i: latest window_i[14] from u_inflate/u_dec/gain118249
  set_port_budget window_i 300 50
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # value_rank_i to value_o 742 of 2710 ps, window_i to len_o 572 of 2160 ps, window_i to ok_o 1193
  # of 2050 ps, window_i to rank_o 712 of 1330 ps, window_i to step_o 1172 of 1690 ps
}
dict set budget_sections abz_lz_unpack {
  # dict_sum_fail_o: earliest required dict_sum_fail_o at u_deflate/_16389_
  set_port_budget dict_sum_fail_o 210 40
  # dict_sum_o: earliest required dict_sum_o[20] at u_deflate/gain53413
  set_port_budget dict_sum_o 490 10
  # dict_sum_used_o: earliest required dict_sum_used_o at u_deflate/_15937_
  set_port_budget dict_sum_used_o 480 20
  # dict_sum_valid_o: earliest required dict_sum_valid_o at u_deflate/u_dict_fifo/_10165_
  set_port_budget dict_sum_valid_o 370 20
  # grp_o: earliest required grp_o[23] at u_deflate/u_lz_match/gain92541
  set_port_budget grp_o 440 0
  # grp_ready_i: latest grp_ready_i from u_deflate/u_lz_match/_11259_
  set_port_budget grp_ready_i 790 70
  # grp_valid_o: earliest required grp_valid_o at u_deflate/u_lz_match/_07143_
  set_port_budget grp_valid_o 1650 30
  # job_i: latest job_i[357] from u_verify/_8279_
  set_port_budget job_i 210 60
  # job_ready_o: earliest required job_ready_o at u_deflate/u_lz_match/_11260_
  set_port_budget job_ready_o 500 40
  # job_valid_i: latest job_valid_i from u_deflate/u_lz_match/_11256_
  set_port_budget job_valid_i 440 90
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/gain125662
  set_port_budget rst_ni 340 100
  # src_i: latest src_i[8] from gain152506
  set_port_budget src_i 140 40
  # src_ready_o: earliest required src_ready_o at u_dma_rd/u_csrc.u_data/_4281_
  set_port_budget src_ready_o 920 30
  # src_valid_i: latest src_valid_i from u_dma_rd/u_csrc.u_data/_4314_
  set_port_budget src_valid_i 190 50
}
dict set budget_sections abz_lz_hash {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41039
  set_port_budget adv_i 760 160
  # bank_req_o: earliest required bank_req_o[31] at u_deflate/u_lz_match/u_table/_318926_
  set_port_budget bank_req_o 310 -10
  # hash_ctl_i: latest hash_ctl_i[112] from u_deflate/u_lz_match/_06991_
  set_port_budget hash_ctl_i 130 40
  # lane_req_o: earliest required lane_req_o[144] at u_deflate/u_lz_match/gain114639
  set_port_budget lane_req_o 540 0
  # next_ctl_i: latest next_ctl_i[67] from u_deflate/u_lz_match/_07075_
  set_port_budget next_ctl_i 130 40
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/gain124017
  set_port_budget rst_ni 340 100
}
dict set budget_sections abz_lz_table {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41037
  set_port_budget adv_i 840 160
  # arb_ctl_i: latest arb_ctl_i[135] from u_deflate/u_lz_match/_05940_
  set_port_budget arb_ctl_i 110 40
  # bank_req_i: latest bank_req_i[174] from u_deflate/u_lz_match/u_hash/_16417_
  set_port_budget bank_req_i 1000 80
  # cand_ctl_i: latest cand_ctl_i[32] from u_deflate/u_lz_match/_06526_
  set_port_budget cand_ctl_i 120 40
  # cand_o: earliest required cand_o[18] at u_deflate/u_lz_match/u_window/_05922_
  set_port_budget cand_o 930 20
  # chain_o: earliest required chain_o[78] at u_deflate/u_lz_match/u_window/_06548_
  set_port_budget chain_o 990 -20
  # evt_o: earliest required evt_o[0] at u_deflate/u_lz_match/_07801_
  set_port_budget evt_o 300 20
  # inj_i: latest inj_i[1] from u_integrity/_1862_
  set_port_budget inj_i 110 40
  # lane_req_i: latest lane_req_i[215] from u_deflate/u_lz_match/u_hash/_16917_
  set_port_budget lane_req_i 980 40
  # ram_ctl_i: latest ram_ctl_i[135] from u_deflate/u_lz_match/_05924_
  set_port_budget ram_ctl_i 110 40
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/gain124120
  set_port_budget rst_ni 340 70
  # stall_o: earliest required stall_o at u_deflate/u_lz_match/_07142_
  set_port_budget stall_o 1580 20
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # cand_ctl_i to stall_o 107 of 1300 ps
}
dict set budget_sections abz_lz_window {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41037
  set_port_budget adv_i 840 160
  # cand_i: latest cand_i[166] from u_deflate/u_lz_match/u_table/_318940_
  set_port_budget cand_i 160 40
  # chain_i: latest chain_i[33] from u_deflate/u_lz_match/gain136424
  set_port_budget chain_i 260 40
  # cmp_ctl_i: latest cmp_ctl_i[103] from u_deflate/u_lz_match/gain148818
  set_port_budget cmp_ctl_i 180 40
  # cmp_cut_i: latest cmp_cut_i from u_deflate/u_lz_match/u_select/_5458_
  set_port_budget cmp_cut_i 420 80
  # cont_i: latest cont_i[41] from u_deflate/u_lz_match/u_select/_4951_
  set_port_budget cont_i 1260 50
  # cont_o: earliest required cont_o at u_deflate/u_lz_match/u_select/_3405_
  set_port_budget cont_o 1830 20
  # ecc_err_o: earliest required ecc_err_o at u_deflate/u_lz_match/u_select/_3427_
  set_port_budget ecc_err_o 1810 20
  # evt_o: earliest required evt_o[1] at u_deflate/u_lz_match/_11258_
  set_port_budget evt_o 300 20
  # inj_i: latest inj_i[1] from u_integrity/_1860_
  set_port_budget inj_i 110 40
  # len_o: earliest required len_o[39] at u_deflate/u_lz_match/u_select/_3404_
  set_port_budget len_o 1970 0
  # link_evt_o: earliest required link_evt_o[0] at u_deflate/u_lz_match/_07801_
  set_port_budget link_evt_o 300 20
  # link_inj_i: latest link_inj_i[1] from u_integrity/_0936_
  set_port_budget link_inj_i 110 40
  # rst_ni: latest rst_ni from u_deflate/gain125808
  set_port_budget rst_ni 380 100
  # save_corrected_o: earliest required save_corrected_o[1] at u_deflate/u_lz_match/u_save/_24908_
  set_port_budget save_corrected_o 100 10
  # save_data_o: earliest required save_data_o[191] at u_deflate/u_lz_match/u_save/_24445_
  set_port_budget save_data_o 90 20
  # save_row_i: latest save_row_i[0] from u_deflate/u_lz_match/gain142069
  set_port_budget save_row_i 170 40
  # save_sel_i: latest save_sel_i from u_deflate/u_lz_match/u_save/_12691_
  set_port_budget save_sel_i 110 40
  # save_uncorrectable_o: earliest required save_uncorrectable_o[1] at
  # u_deflate/u_lz_match/u_save/_24905_
  set_port_budget save_uncorrectable_o 130 10
  # walk_busy_o: earliest required walk_busy_o at u_deflate/u_lz_match/_07142_
  set_port_budget walk_busy_o 1570 20
  # wrd_ctl_i: latest wrd_ctl_i[114] from u_deflate/u_lz_match/gain142569
  set_port_budget wrd_ctl_i 290 40
}
dict set budget_sections abz_lz_window_lane {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41038
  set_port_budget adv_i 800 180
  # compare_group_i: latest compare_group_i[48] from u_deflate/u_lz_match/gain148818
  set_port_budget compare_group_i 180 60
  # compare_links_i: latest compare_links_i[56] from u_deflate/u_lz_match/u_window/_05167_
  set_port_budget compare_links_i 120 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_10459_
  set_port_budget corrected_o 240 50
  # deep_i: latest deep_i from u_deflate/u_lz_match/u_window/gain62134
  set_port_budget deep_i 670 270
  # depth_i: latest depth_i[5] from u_deflate/u_lz_match/u_window/gain113094
  set_port_budget depth_i 210 70
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain133035
  set_port_budget inject_i 180 50
  # limit_i: latest limit_i[3] from u_deflate/u_lz_match/u_window/_08052_
  set_port_budget limit_i 890 60
  # link_corrected_o: earliest required link_corrected_o at u_deflate/u_lz_match/u_window/_10465_
  set_port_budget link_corrected_o 190 40
  # link_inject_i: latest link_inject_i[0] from u_deflate/u_lz_match/u_window/gain133036
  set_port_budget link_inject_i 180 50
  # link_uncorrectable_o: earliest required link_uncorrectable_o at
  # u_deflate/u_lz_match/u_window/_10468_
  set_port_budget link_uncorrectable_o 190 40
  # read_addr_i: latest read_addr_i[11] from u_deflate/u_lz_match/u_window/_05991_
  set_port_budget read_addr_i 1480 60
  # read_distance_i: latest read_distance_i[2] from u_deflate/u_lz_match/u_window/_08307_
  set_port_budget read_distance_i 1480 60
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_10189_
  set_port_budget read_row_next_i 1630 70
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_10181_
  set_port_budget read_valid_i 1520 70
  # result_o: earliest required result_o[38] at u_deflate/u_lz_match/u_window/_07943_
  set_port_budget result_o 100 0
  # room_i: latest room_i[3] from u_deflate/u_lz_match/u_window/_06730_
  set_port_budget room_i 580 70
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/u_window/gain125671
  set_port_budget rst_ni 380 120
  # save_corrected_o: earliest required save_corrected_o[1] at u_deflate/u_lz_match/u_save/_24908_
  set_port_budget save_corrected_o 100 10
  # save_data_o: earliest required save_data_o[191] at u_deflate/u_lz_match/u_save/_24445_
  set_port_budget save_data_o 90 20
  # save_row_i: latest save_row_i[8] from u_deflate/u_lz_match/u_window/gain142070
  set_port_budget save_row_i 160 40
  # save_sel_i: latest save_sel_i from u_deflate/u_lz_match/u_save/_12691_
  set_port_budget save_sel_i 110 40
  # save_uncorrectable_o: earliest required save_uncorrectable_o[1] at
  # u_deflate/u_lz_match/u_save/_24905_
  set_port_budget save_uncorrectable_o 130 10
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_08069_
  set_port_budget uncorrectable_o 250 20
  # walk_i: latest walk_i from u_deflate/u_lz_match/u_window/_10169_
  set_port_budget walk_i 1490 70
  # walking_o: earliest required walking_o at u_deflate/u_lz_match/u_window/gain92478
  set_port_budget walking_o 1740 20
  # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/gain142569
  set_port_budget write_group_i 290 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain32687
  set_port_budget write_i 960 110
  # write_links_i: latest write_links_i[70] from u_deflate/u_lz_match/u_window/gain140291
  set_port_budget write_links_i 290 50
  # write_slot_i: latest write_slot_i[6] from u_deflate/u_lz_match/gain147618
  set_port_budget write_slot_i 240 50
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # limit_i to corrected_o 351 of 1870 ps, limit_i to uncorrectable_o 383 of 1860 ps, write_group_i
  # to link_corrected_o 682 of 2520 ps, write_group_i to link_uncorrectable_o 690 of 2520 ps,
  # write_group_i to result_o 920 of 2610 ps
}
dict set budget_sections {abz_lz_window_lane Lane 1} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41038
  set_port_budget adv_i 800 160
  # compare_group_i: latest compare_group_i[48] from u_deflate/u_lz_match/gain148818
  set_port_budget compare_group_i 180 40
  # compare_links_i: latest compare_links_i[56] from u_deflate/u_lz_match/u_window/_05167_
  set_port_budget compare_links_i 120 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_10459_
  set_port_budget corrected_o 240 60
  # deep_i: latest deep_i from u_deflate/u_lz_match/u_window/gain62134
  set_port_budget deep_i 670 270
  # depth_i: latest depth_i[5] from u_deflate/u_lz_match/u_window/gain113094
  set_port_budget depth_i 210 70
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain133035
  set_port_budget inject_i 180 50
  # limit_i: latest limit_i[2] from u_deflate/u_lz_match/u_window/_07248_
  set_port_budget limit_i 730 70
  # link_corrected_o: earliest required link_corrected_o at u_deflate/u_lz_match/u_window/_10465_
  set_port_budget link_corrected_o 190 40
  # link_inject_i: latest link_inject_i[0] from u_deflate/u_lz_match/u_window/gain133036
  set_port_budget link_inject_i 180 50
  # link_uncorrectable_o: earliest required link_uncorrectable_o at
  # u_deflate/u_lz_match/u_window/_10468_
  set_port_budget link_uncorrectable_o 190 40
  # read_addr_i: latest read_addr_i[4] from u_deflate/u_lz_match/u_window/_08386_
  set_port_budget read_addr_i 710 50
  # read_distance_i: latest read_distance_i[3] from u_deflate/u_lz_match/u_window/_08530_
  set_port_budget read_distance_i 640 50
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_05859_
  set_port_budget read_row_next_i 750 90
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_10266_
  set_port_budget read_valid_i 760 70
  # result_o: earliest required result_o[18] at u_deflate/u_lz_match/u_window/_07892_
  set_port_budget result_o 100 0
  # room_i: latest room_i[1] from u_deflate/u_lz_match/u_window/_08683_
  set_port_budget room_i 550 90
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/u_window/gain125692
  set_port_budget rst_ni 380 140
  # save_row_i: latest save_row_i[0] from u_deflate/u_lz_match/gain142069
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_08069_
  set_port_budget uncorrectable_o 250 60
  # walk_i: latest walk_i from u_deflate/u_lz_match/u_window/_10261_
  set_port_budget walk_i 740 50
  # walking_o: earliest required walking_o at u_deflate/u_lz_match/u_window/gain112728
  set_port_budget walking_o 1740 20
  # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/u_window/gain142570
  set_port_budget write_group_i 290 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain32687
  set_port_budget write_i 960 110
  # write_links_i: latest write_links_i[70] from u_deflate/u_lz_match/u_window/gain140291
  set_port_budget write_links_i 290 40
  # write_slot_i: latest write_slot_i[10] from u_deflate/u_lz_match/u_window/gain148943
  set_port_budget write_slot_i 210 50
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # limit_i to corrected_o 329 of 2030 ps, limit_i to uncorrectable_o 331 of 2020 ps, write_group_i
  # to link_corrected_o 660 of 2520 ps, write_group_i to link_uncorrectable_o 667 of 2520 ps,
  # write_group_i to result_o 999 of 2610 ps
}
dict set budget_sections {abz_lz_window_lane Lane 2} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41037
  set_port_budget adv_i 840 160
  # compare_group_i: latest compare_group_i[48] from u_deflate/u_lz_match/gain148818
  set_port_budget compare_group_i 180 40
  # compare_links_i: latest compare_links_i[56] from u_deflate/u_lz_match/u_window/_05167_
  set_port_budget compare_links_i 120 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_10459_
  set_port_budget corrected_o 230 50
  # deep_i: latest deep_i from u_deflate/u_lz_match/u_window/gain62134
  set_port_budget deep_i 670 270
  # depth_i: latest depth_i[5] from u_deflate/u_lz_match/u_window/gain113094
  set_port_budget depth_i 210 70
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain133035
  set_port_budget inject_i 180 50
  # limit_i: latest limit_i[1] from u_deflate/u_lz_match/u_window/_07237_
  set_port_budget limit_i 720 70
  # link_corrected_o: earliest required link_corrected_o at u_deflate/u_lz_match/u_window/_10465_
  set_port_budget link_corrected_o 180 40
  # link_inject_i: latest link_inject_i[0] from u_deflate/u_lz_match/u_window/gain133036
  set_port_budget link_inject_i 180 50
  # link_uncorrectable_o: earliest required link_uncorrectable_o at
  # u_deflate/u_lz_match/u_window/_10468_
  set_port_budget link_uncorrectable_o 180 40
  # read_addr_i: latest read_addr_i[4] from u_deflate/u_lz_match/u_window/_08491_
  set_port_budget read_addr_i 710 50
  # read_distance_i: latest read_distance_i[10] from u_deflate/u_lz_match/u_window/_08356_
  set_port_budget read_distance_i 720 50
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_09766_
  set_port_budget read_row_next_i 760 70
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_10354_
  set_port_budget read_valid_i 820 70
  # result_o: earliest required result_o[0] at u_deflate/u_lz_match/u_window/_07837_
  set_port_budget result_o 100 0
  # room_i: latest room_i[1] from u_deflate/u_lz_match/u_window/_08629_
  set_port_budget room_i 620 90
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/u_window/gain125692
  set_port_budget rst_ni 380 140
  # save_row_i: latest save_row_i[0] from u_deflate/u_lz_match/gain142069
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_08069_
  set_port_budget uncorrectable_o 250 50
  # walk_i: latest walk_i from u_deflate/u_lz_match/u_window/_10349_
  set_port_budget walk_i 790 90
  # walking_o: earliest required walking_o at u_deflate/u_lz_match/u_window/gain102245
  set_port_budget walking_o 1730 20
  # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/u_window/gain142571
  set_port_budget write_group_i 290 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain32687
  set_port_budget write_i 960 110
  # write_links_i: latest write_links_i[70] from u_deflate/u_lz_match/u_window/gain140292
  set_port_budget write_links_i 290 40
  # write_slot_i: latest write_slot_i[10] from u_deflate/u_lz_match/u_window/gain148944
  set_port_budget write_slot_i 210 50
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # limit_i to corrected_o 380 of 2050 ps, limit_i to uncorrectable_o 385 of 2030 ps, write_group_i
  # to link_corrected_o 726 of 2530 ps, write_group_i to link_uncorrectable_o 733 of 2530 ps,
  # write_group_i to result_o 1035 of 2610 ps
}
dict set budget_sections {abz_lz_window_lane Lane 3} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41039
  set_port_budget adv_i 760 160
  # compare_group_i: latest compare_group_i[48] from u_deflate/u_lz_match/gain148818
  set_port_budget compare_group_i 180 40
  # compare_links_i: latest compare_links_i[56] from u_deflate/u_lz_match/u_window/_05167_
  set_port_budget compare_links_i 120 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_10459_
  set_port_budget corrected_o 230 50
  # deep_i: latest deep_i from u_deflate/u_lz_match/u_window/gain62134
  set_port_budget deep_i 670 270
  # depth_i: latest depth_i[5] from u_deflate/u_lz_match/u_window/gain113094
  set_port_budget depth_i 210 70
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain133035
  set_port_budget inject_i 180 50
  # limit_i: latest limit_i[3] from u_deflate/u_lz_match/u_window/_07213_
  set_port_budget limit_i 710 70
  # link_corrected_o: earliest required link_corrected_o at u_deflate/u_lz_match/u_window/_10465_
  set_port_budget link_corrected_o 190 40
  # link_inject_i: latest link_inject_i[0] from u_deflate/u_lz_match/u_window/gain133036
  set_port_budget link_inject_i 180 50
  # link_uncorrectable_o: earliest required link_uncorrectable_o at
  # u_deflate/u_lz_match/u_window/_10468_
  set_port_budget link_uncorrectable_o 190 40
  # read_addr_i: latest read_addr_i[4] from u_deflate/u_lz_match/u_window/_08471_
  set_port_budget read_addr_i 710 50
  # read_distance_i: latest read_distance_i[4] from u_deflate/u_lz_match/u_window/_08454_
  set_port_budget read_distance_i 650 50
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_06516_
  set_port_budget read_row_next_i 720 100
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_10433_
  set_port_budget read_valid_i 780 70
  # result_o: earliest required result_o[22] at u_deflate/u_lz_match/u_window/_07693_
  set_port_budget result_o 100 0
  # room_i: latest room_i[0] from u_deflate/u_lz_match/u_window/_06161_
  set_port_budget room_i 610 70
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/u_window/gain125703
  set_port_budget rst_ni 380 140
  # save_row_i: latest save_row_i[0] from u_deflate/u_lz_match/gain142069
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_08069_
  set_port_budget uncorrectable_o 250 50
  # walk_i: latest walk_i from u_deflate/u_lz_match/u_window/_10429_
  set_port_budget walk_i 710 100
  # walking_o: earliest required walking_o at u_deflate/u_lz_match/u_window/gain102057
  set_port_budget walking_o 1740 20
  # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/u_window/gain142571
  set_port_budget write_group_i 290 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain32688
  set_port_budget write_i 960 110
  # write_links_i: latest write_links_i[70] from u_deflate/u_lz_match/u_window/gain140294
  set_port_budget write_links_i 290 40
  # write_slot_i: latest write_slot_i[10] from u_deflate/u_lz_match/u_window/gain148944
  set_port_budget write_slot_i 210 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # limit_i to corrected_o 381 of 2060 ps, limit_i to uncorrectable_o 385 of 2040 ps, write_group_i
  # to link_corrected_o 715 of 2520 ps, write_group_i to link_uncorrectable_o 723 of 2520 ps,
  # write_group_i to result_o 989 of 2610 ps
}
dict set budget_sections {abz_lz_window_lane Lane 4} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41038
  set_port_budget adv_i 800 180
  # compare_group_i: latest compare_group_i[48] from u_deflate/u_lz_match/gain148818
  set_port_budget compare_group_i 180 40
  # compare_links_i: latest compare_links_i[56] from u_deflate/u_lz_match/u_window/_05167_
  set_port_budget compare_links_i 120 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_10460_
  set_port_budget corrected_o 170 40
  # deep_i: latest deep_i from u_deflate/u_lz_match/u_window/gain62134
  set_port_budget deep_i 670 270
  # depth_i: latest depth_i[5] from u_deflate/u_lz_match/u_window/gain113094
  set_port_budget depth_i 210 70
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain133035
  set_port_budget inject_i 180 50
  # limit_i: latest limit_i[1] from u_deflate/u_lz_match/u_window/_08065_
  set_port_budget limit_i 680 80
  # link_corrected_o: earliest required link_corrected_o at u_deflate/u_lz_match/u_window/_10466_
  set_port_budget link_corrected_o 130 30
  # link_inject_i: latest link_inject_i[0] from u_deflate/u_lz_match/u_window/gain133036
  set_port_budget link_inject_i 180 50
  # link_uncorrectable_o: earliest required link_uncorrectable_o at
  # u_deflate/u_lz_match/u_window/_10469_
  set_port_budget link_uncorrectable_o 130 30
  # read_addr_i: latest read_addr_i[4] from u_deflate/u_lz_match/u_window/_08238_
  set_port_budget read_addr_i 710 50
  # read_distance_i: latest read_distance_i[3] from u_deflate/u_lz_match/u_window/_08342_
  set_port_budget read_distance_i 720 50
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_06300_
  set_port_budget read_row_next_i 740 100
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_10438_
  set_port_budget read_valid_i 770 70
  # result_o: earliest required result_o[23] at u_deflate/u_lz_match/u_window/_07595_
  set_port_budget result_o 100 0
  # room_i: latest room_i[3] from u_deflate/u_lz_match/u_window/_07187_
  set_port_budget room_i 630 90
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/u_window/gain125714
  set_port_budget rst_ni 380 140
  # save_row_i: latest save_row_i[0] from u_deflate/u_lz_match/gain142069
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_08070_
  set_port_budget uncorrectable_o 190 40
  # walk_i: latest walk_i from u_deflate/u_lz_match/u_window/_09898_
  set_port_budget walk_i 740 80
  # walking_o: earliest required walking_o at u_deflate/u_lz_match/u_window/gain91361
  set_port_budget walking_o 1680 20
  # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/u_window/gain142573
  set_port_budget write_group_i 290 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain32688
  set_port_budget write_i 960 110
  # write_links_i: latest write_links_i[70] from u_deflate/u_lz_match/u_window/gain140294
  set_port_budget write_links_i 290 40
  # write_slot_i: latest write_slot_i[6] from u_deflate/u_lz_match/u_window/gain147647
  set_port_budget write_slot_i 210 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # limit_i to corrected_o 348 of 2150 ps, limit_i to uncorrectable_o 352 of 2130 ps, write_group_i
  # to link_corrected_o 666 of 2580 ps, write_group_i to link_uncorrectable_o 667 of 2580 ps,
  # write_group_i to result_o 914 of 2610 ps
}
dict set budget_sections {abz_lz_window_lane Lane 5} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41038
  set_port_budget adv_i 800 160
  # compare_group_i: latest compare_group_i[48] from u_deflate/u_lz_match/gain148818
  set_port_budget compare_group_i 180 40
  # compare_links_i: latest compare_links_i[56] from u_deflate/u_lz_match/u_window/_05167_
  set_port_budget compare_links_i 120 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_10460_
  set_port_budget corrected_o 180 40
  # deep_i: latest deep_i from u_deflate/u_lz_match/u_window/gain62134
  set_port_budget deep_i 670 270
  # depth_i: latest depth_i[5] from u_deflate/u_lz_match/u_window/gain113094
  set_port_budget depth_i 210 70
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain133035
  set_port_budget inject_i 180 50
  # limit_i: latest limit_i[4] from u_deflate/u_lz_match/u_window/_10590_
  set_port_budget limit_i 710 70
  # link_corrected_o: earliest required link_corrected_o at u_deflate/u_lz_match/u_window/_10466_
  set_port_budget link_corrected_o 130 30
  # link_inject_i: latest link_inject_i[0] from u_deflate/u_lz_match/u_window/gain133036
  set_port_budget link_inject_i 180 50
  # link_uncorrectable_o: earliest required link_uncorrectable_o at
  # u_deflate/u_lz_match/u_window/_10469_
  set_port_budget link_uncorrectable_o 130 30
  # read_addr_i: latest read_addr_i[2] from u_deflate/u_lz_match/u_window/_08226_
  set_port_budget read_addr_i 730 50
  # read_distance_i: latest read_distance_i[12] from u_deflate/u_lz_match/u_window/_08405_
  set_port_budget read_distance_i 720 50
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_07004_
  set_port_budget read_row_next_i 700 90
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_10442_
  set_port_budget read_valid_i 760 70
  # result_o: earliest required result_o[0] at u_deflate/u_lz_match/u_window/_07551_
  set_port_budget result_o 100 0
  # room_i: latest room_i[3] from u_deflate/u_lz_match/u_window/_08724_
  set_port_budget room_i 540 80
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/u_window/gain125725
  set_port_budget rst_ni 380 140
  # save_row_i: latest save_row_i[0] from u_deflate/u_lz_match/gain142069
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_08070_
  set_port_budget uncorrectable_o 190 40
  # walk_i: latest walk_i from u_deflate/u_lz_match/u_window/_09974_
  set_port_budget walk_i 690 90
  # walking_o: earliest required walking_o at u_deflate/u_lz_match/u_window/gain101683
  set_port_budget walking_o 1680 20
  # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/u_window/gain142573
  set_port_budget write_group_i 290 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain32688
  set_port_budget write_i 960 110
  # write_links_i: latest write_links_i[70] from u_deflate/u_lz_match/u_window/gain140296
  set_port_budget write_links_i 290 40
  # write_slot_i: latest write_slot_i[6] from u_deflate/u_lz_match/u_window/gain147639
  set_port_budget write_slot_i 210 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # limit_i to corrected_o 375 of 2110 ps, limit_i to uncorrectable_o 379 of 2100 ps, write_group_i
  # to link_corrected_o 629 of 2580 ps, write_group_i to link_uncorrectable_o 637 of 2580 ps,
  # write_group_i to result_o 1008 of 2610 ps
}
dict set budget_sections {abz_lz_window_lane Lane 6} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41039
  set_port_budget adv_i 760 160
  # compare_group_i: latest compare_group_i[48] from u_deflate/u_lz_match/gain148818
  set_port_budget compare_group_i 180 40
  # compare_links_i: latest compare_links_i[56] from u_deflate/u_lz_match/u_window/_05167_
  set_port_budget compare_links_i 120 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_10460_
  set_port_budget corrected_o 170 30
  # deep_i: latest deep_i from u_deflate/u_lz_match/u_window/gain62134
  set_port_budget deep_i 670 270
  # depth_i: latest depth_i[5] from u_deflate/u_lz_match/u_window/gain113094
  set_port_budget depth_i 210 70
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain133035
  set_port_budget inject_i 180 50
  # limit_i: latest limit_i[1] from u_deflate/u_lz_match/u_window/_07258_
  set_port_budget limit_i 730 70
  # link_corrected_o: earliest required link_corrected_o at u_deflate/u_lz_match/u_window/_10466_
  set_port_budget link_corrected_o 120 20
  # link_inject_i: latest link_inject_i[0] from u_deflate/u_lz_match/u_window/gain133036
  set_port_budget link_inject_i 180 50
  # link_uncorrectable_o: earliest required link_uncorrectable_o at
  # u_deflate/u_lz_match/u_window/_10469_
  set_port_budget link_uncorrectable_o 120 30
  # read_addr_i: latest read_addr_i[4] from u_deflate/u_lz_match/u_window/_08195_
  set_port_budget read_addr_i 710 50
  # read_distance_i: latest read_distance_i[12] from u_deflate/u_lz_match/u_window/_08143_
  set_port_budget read_distance_i 720 50
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_09781_
  set_port_budget read_row_next_i 700 80
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_10448_
  set_port_budget read_valid_i 780 70
  # result_o: earliest required result_o[0] at u_deflate/u_lz_match/u_window/_07456_
  set_port_budget result_o 100 0
  # room_i: latest room_i[2] from u_deflate/u_lz_match/u_window/_08679_
  set_port_budget room_i 640 80
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/u_window/gain125746
  set_port_budget rst_ni 380 100
  # save_row_i: latest save_row_i[0] from u_deflate/u_lz_match/gain142069
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_08070_
  set_port_budget uncorrectable_o 180 40
  # walk_i: latest walk_i from u_deflate/u_lz_match/u_window/_10037_
  set_port_budget walk_i 760 70
  # walking_o: earliest required walking_o at u_deflate/u_lz_match/u_window/gain101492
  set_port_budget walking_o 1670 20
  # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/u_window/gain142574
  set_port_budget write_group_i 290 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain32688
  set_port_budget write_i 960 110
  # write_links_i: latest write_links_i[70] from u_deflate/u_lz_match/u_window/gain140296
  set_port_budget write_links_i 290 40
  # write_slot_i: latest write_slot_i[6] from u_deflate/u_lz_match/u_window/gain147639
  set_port_budget write_slot_i 210 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # limit_i to corrected_o 361 of 2100 ps, limit_i to uncorrectable_o 392 of 2090 ps, write_group_i
  # to link_corrected_o 698 of 2590 ps, write_group_i to link_uncorrectable_o 679 of 2590 ps,
  # write_group_i to result_o 1020 of 2610 ps
}
dict set budget_sections {abz_lz_window_lane Lane 7} {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41038
  set_port_budget adv_i 800 180
  # compare_group_i: latest compare_group_i[43] from u_deflate/u_lz_match/gain148824
  set_port_budget compare_group_i 180 40
  # compare_links_i: latest compare_links_i[56] from u_deflate/u_lz_match/u_window/_05167_
  set_port_budget compare_links_i 120 40
  # corrected_o: earliest required corrected_o at u_deflate/u_lz_match/u_window/_10460_
  set_port_budget corrected_o 170 40
  # deep_i: latest deep_i from u_deflate/u_lz_match/u_window/gain62134
  set_port_budget deep_i 670 270
  # depth_i: latest depth_i[5] from u_deflate/u_lz_match/u_window/gain113094
  set_port_budget depth_i 210 70
  # inject_i: latest inject_i[0] from u_deflate/u_lz_match/u_window/gain133035
  set_port_budget inject_i 180 50
  # limit_i: latest limit_i[2] from u_deflate/u_lz_match/u_window/_08028_
  set_port_budget limit_i 670 80
  # link_corrected_o: earliest required link_corrected_o at u_deflate/u_lz_match/u_window/_10466_
  set_port_budget link_corrected_o 130 30
  # link_inject_i: latest link_inject_i[0] from u_deflate/u_lz_match/u_window/gain133036
  set_port_budget link_inject_i 180 50
  # link_uncorrectable_o: earliest required link_uncorrectable_o at
  # u_deflate/u_lz_match/u_window/_10469_
  set_port_budget link_uncorrectable_o 120 30
  # read_addr_i: latest read_addr_i[3] from u_deflate/u_lz_match/u_window/_08132_
  set_port_budget read_addr_i 740 50
  # read_distance_i: latest read_distance_i[10] from u_deflate/u_lz_match/u_window/_08091_
  set_port_budget read_distance_i 710 50
  # read_row_next_i: latest read_row_next_i[8] from u_deflate/u_lz_match/u_window/_09805_
  set_port_budget read_row_next_i 730 80
  # read_valid_i: latest read_valid_i from u_deflate/u_lz_match/u_window/_10454_
  set_port_budget read_valid_i 770 70
  # result_o: earliest required result_o[19] at u_deflate/u_lz_match/u_window/_07318_
  set_port_budget result_o 100 0
  # room_i: latest room_i[2] from u_deflate/u_lz_match/u_window/_06811_
  set_port_budget room_i 560 70
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/u_window/gain125746
  set_port_budget rst_ni 380 120
  # save_row_i: latest save_row_i[0] from u_deflate/u_lz_match/gain142069
  set_port_budget save_row_i 170 50
  # uncorrectable_o: earliest required uncorrectable_o at u_deflate/u_lz_match/u_window/_08070_
  set_port_budget uncorrectable_o 190 40
  # walk_i: latest walk_i from u_deflate/u_lz_match/u_window/_10092_
  set_port_budget walk_i 730 70
  # walking_o: earliest required walking_o at u_deflate/u_lz_match/u_window/gain101313
  set_port_budget walking_o 1670 20
  # write_group_i: latest write_group_i[59] from u_deflate/u_lz_match/u_window/gain142575
  set_port_budget write_group_i 250 40
  # write_i: latest write_i from u_deflate/u_lz_match/u_window/gain32688
  set_port_budget write_i 960 90
  # write_links_i: latest write_links_i[70] from u_deflate/u_lz_match/u_window/gain140297
  set_port_budget write_links_i 290 40
  # write_slot_i: latest write_slot_i[6] from u_deflate/u_lz_match/gain147646
  set_port_budget write_slot_i 210 40
  # save_corrected_o, save_data_o, save_sel_i, save_uncorrectable_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # compare_group_i to link_corrected_o 623 of 2690 ps, compare_group_i to link_uncorrectable_o 629
  # of 2700 ps, compare_group_i to result_o 933 of 2720 ps, limit_i to corrected_o 335 of 2160 ps,
  # limit_i to uncorrectable_o 339 of 2140 ps, write_group_i to link_corrected_o 711 of 2620 ps,
  # write_group_i to link_uncorrectable_o 716 of 2630 ps, write_group_i to result_o 959 of 2650 ps
}
dict set budget_sections abz_lz_select {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41037
  set_port_budget adv_i 840 160
  # cmp_ctl_i: latest cmp_ctl_i[144] from u_deflate/u_lz_match/_05883_
  set_port_budget cmp_ctl_i 120 40
  # cmp_cut_o: earliest required cmp_cut_o at u_deflate/u_lz_match/u_window/_07198_
  set_port_budget cmp_cut_o 1360 120
  # cont_i: latest cont_i from u_deflate/u_lz_match/u_window/_05078_
  set_port_budget cont_i 120 40
  # cont_o: earliest required cont_o[47] at u_deflate/u_lz_match/u_window/_05981_
  set_port_budget cont_o 890 0
  # ecc_err_i: latest ecc_err_i from u_deflate/u_lz_match/u_window/_05077_
  set_port_budget ecc_err_i 110 40
  # grp_o: earliest required grp_o[64] at u_deflate/u_lz_match/gain53893
  set_port_budget grp_o 480 -50
  # grp_push_o: earliest required grp_push_o at u_deflate/u_lz_match/u_outq.u_grp_fifo/_2455_
  set_port_budget grp_push_o 400 30
  # len_i: latest len_i[300] from u_deflate/u_lz_match/u_window/_05086_
  set_port_budget len_i 130 40
  # len_o: earliest required len_o[6] at u_deflate/u_lz_match/gain40934
  set_port_budget len_o 160 10
  # len_push_o: earliest required len_push_o at u_deflate/u_lz_match/_07148_
  set_port_budget len_push_o 430 40
  # out_ctl_i: latest out_ctl_i[144] from u_deflate/u_lz_match/_05851_
  set_port_budget out_ctl_i 110 40
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/gain124101
  set_port_budget rst_ni 340 100
  # sel_ctl_i: latest sel_ctl_i[144] from u_deflate/u_lz_match/_05867_
  set_port_budget sel_ctl_i 130 40
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # adv_i to grp_push_o 124 of 1760 ps, cmp_ctl_i to cmp_cut_o 246 of 1520 ps, cmp_ctl_i to cont_o
  # 942 of 1990 ps, cmp_ctl_i to len_o 539 of 2720 ps, cmp_ctl_i to len_push_o 414 of 2450 ps,
  # cont_i to grp_o 462 of 2400 ps, ecc_err_i to grp_o 261 of 2410 ps, len_i to cont_o 968 of 1980
  # ps, len_i to grp_o 482 of 2390 ps, len_i to len_o 561 of 2710 ps, len_i to len_push_o 436 of
  # 2440 ps, out_ctl_i to grp_o 28 of 2410 ps, out_ctl_i to grp_push_o 93 of 2490 ps, sel_ctl_i to
  # grp_o 471 of 2390 ps
}
dict set budget_sections abz_lz_save {
  # adv_i: latest adv_i from u_deflate/u_lz_match/gain41037
  set_port_budget adv_i 840 160
  # corrected_i: latest corrected_i[1] from u_deflate/u_lz_match/u_window/g_lane[0].u_lane/_10266_
  set_port_budget corrected_i 800 60
  # ctx_o: earliest required ctx_o[10] at u_dma_wr/g_cctx.u_cctx.u_chan/_17902_
  set_port_budget ctx_o 1370 0
  # ctx_ready_i: latest ctx_ready_i from u_dma_wr/g_cctx.u_cctx.u_chan/_23996_
  set_port_budget ctx_ready_i 1060 70
  # ctx_req_o: earliest required ctx_req_o[8] at u_dma_wr/_13336_
  set_port_budget ctx_req_o 1010 0
  # ctx_req_ready_i: latest ctx_req_ready_i from gain109032
  set_port_budget ctx_req_ready_i 230 80
  # ctx_req_valid_o: earliest required ctx_req_valid_o at u_dma_wr/g_cctx.u_cctx.u_chan/_23999_
  set_port_budget ctx_req_valid_o 400 10
  # ctx_valid_o: earliest required ctx_valid_o at u_dma_wr/g_cctx.u_cctx.u_chan/_17985_
  set_port_budget ctx_valid_o 950 40
  # data_i: latest data_i[161] from
  # u_deflate/u_lz_match/u_window/g_lane[0].u_lane/g_bank[2].u_byte_dec/_534_
  set_port_budget data_i 970 70
  # evt_o: earliest required evt_o[1] at u_deflate/u_lz_match/_11258_
  set_port_budget evt_o 300 20
  # hold_o: earliest required hold_o at u_deflate/u_lz_match/_07144_
  set_port_budget hold_o 1620 20
  # hold_set_i: latest hold_set_i from u_deflate/u_lz_match/_11262_
  set_port_budget hold_set_i 750 60
  # job_i: latest job_i[237] from u_deflate/gain117019
  set_port_budget job_i 200 60
  # job_room_o: earliest required job_room_o at u_deflate/u_lz_match/_11260_
  set_port_budget job_room_o 500 40
  # job_take_i: latest job_take_i from u_deflate/u_lz_match/_11261_
  set_port_budget job_take_i 460 50
  # res_o: earliest required res_o[0] at u_deflate/_11153_
  set_port_budget res_o 470 -10
  # res_ready_i: latest res_ready_i from u_deflate/_16395_
  set_port_budget res_ready_i 900 100
  # res_valid_o: earliest required res_valid_o at u_deflate/_16391_
  set_port_budget res_valid_o 740 50
  # row_o: earliest required row_o[8] at u_deflate/u_lz_match/u_window/gain142070
  set_port_budget row_o 390 0
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/gain124101
  set_port_budget rst_ni 340 100
  # sel_ctl_i: latest sel_ctl_i[144] from u_deflate/u_lz_match/_05867_
  set_port_budget sel_ctl_i 130 40
  # sel_ecc_err_i: latest sel_ecc_err_i from u_deflate/u_lz_match/u_window/_05077_
  set_port_budget sel_ecc_err_i 110 40
  # sel_o: earliest required sel_o at u_deflate/u_lz_match/u_window/g_lane[0].u_lane/_11860_
  set_port_budget sel_o 460 40
  # uncorrectable_i: latest uncorrectable_i[2] from
  # u_deflate/u_lz_match/u_window/g_lane[0].u_lane/_10268_
  set_port_budget uncorrectable_i 880 60
}
dict set budget_sections abz_lz_save_sum {
  # adler32_o: earliest required adler32_o[31] at u_deflate/u_lz_match/u_save/_22761_
  set_port_budget adler32_o 100 0
  # busy_o: earliest required busy_o at u_deflate/u_lz_match/u_save/_14263_
  set_port_budget busy_o 420 30
  # clear_i: latest clear_i from u_deflate/u_lz_match/u_save/gain114422
  set_port_budget clear_i 280 110
  # data_i: latest data_i[6] from u_deflate/u_lz_match/u_save/_12711_
  set_port_budget data_i 120 40
  # nbytes_i: latest nbytes_i[5] from u_deflate/u_lz_match/u_save/_12689_
  set_port_budget nbytes_i 130 40
  # rst_ni: latest rst_ni from u_deflate/u_lz_match/gain124101
  set_port_budget rst_ni 340 100
  # valid_i: latest valid_i from u_deflate/u_lz_match/u_save/_24910_
  set_port_budget valid_i 1090 60
}
dict set budget_sections abz_tok_hist {
  # cnt_bank_i: latest cnt_bank_i from u_deflate/u_tok_buf/_3180_
  set_port_budget cnt_bank_i 130 50
  # cnt_bytes_i: latest cnt_bytes_i[9] from u_deflate/gain142112
  set_port_budget cnt_bytes_i 180 60
  # cnt_lit_i: latest cnt_lit_i[0] from u_deflate/u_tok_buf/_6618_
  set_port_budget cnt_lit_i 380 60
  # cnt_match_i: latest cnt_match_i[2] from u_deflate/u_lz_match/u_outq.u_grp_fifo/_5486_
  set_port_budget cnt_match_i 140 50
  # cnt_starts_i: latest cnt_starts_i[44] from u_deflate/u_tok_buf/gain62560
  set_port_budget cnt_starts_i 520 50
  # cnt_valid_i: latest cnt_valid_i from u_deflate/u_tok_buf/_5252_
  set_port_budget cnt_valid_i 670 160
  # hist_rd_dist_cnt_o: earliest required hist_rd_dist_cnt_o[15] at
  # u_deflate/u_huff_tree/dist_cnt_q[15]$_DFF_P_
  set_port_budget hist_rd_dist_cnt_o 30 -10
  # hist_rd_dist_sym_i: latest hist_rd_dist_sym_i[0] from u_deflate/u_huff_tree/_06668_
  set_port_budget hist_rd_dist_sym_i 260 50
  # hist_rd_en_i: latest hist_rd_en_i from u_deflate/u_huff_tree/_06248_
  set_port_budget hist_rd_en_i 320 90
  # hist_rd_ll_cnt_o: earliest required hist_rd_ll_cnt_o[16] at
  # u_deflate/u_huff_tree/ll_cnt_q[16]$_DFF_P_
  set_port_budget hist_rd_ll_cnt_o 30 -10
  # hist_rd_ll_sym_i: latest hist_rd_ll_sym_i[4] from u_deflate/u_huff_tree/_05253_
  set_port_budget hist_rd_ll_sym_i 180 50
  # hist_release_i: latest hist_release_i from u_deflate/u_tok_buf/gain94661
  set_port_budget hist_release_i 310 60
  # init_done_o: earliest required init_done_o at u_deflate/u_tok_buf/_3505_
  set_port_budget init_done_o 1060 60
  # rd_bank_i: latest rd_bank_i from u_deflate/u_tok_buf/_3632_
  set_port_budget rd_bank_i 130 50
  # rst_ni: latest rst_ni from u_deflate/u_tok_buf/gain125828
  set_port_budget rst_ni 380 100
}
dict set budget_sections abz_huff_hdr {
  # cl_first_code_i: latest cl_first_code_i[75] from
  # u_deflate/u_huff_tree/u_cl_build.u_canon/first_code_o[75]$_DFF_P_
  set_port_budget cl_first_code_i 110 40
  # cl_rd_len_i: latest cl_rd_len_i[2] from u_deflate/u_huff_tree/u_cl_build.u_rank/_2871_
  set_port_budget cl_rd_len_i 550 50
  # cl_rd_sym_o: earliest required cl_rd_sym_o[0] at u_deflate/u_huff_tree/u_cl_build.u_rank/_1582_
  set_port_budget cl_rd_sym_o 360 20
  # done_o: earliest required done_o at u_deflate/u_huff_tree/_06277_
  set_port_budget done_o 220 50
  # hdist_i: latest hdist_i[0] from u_deflate/u_huff_tree/_05247_
  set_port_budget hdist_i 150 40
  # hdr_bits_o: earliest required hdr_bits_o[3] at u_deflate/u_huff_tree/_05332_
  set_port_budget hdr_bits_o 910 10
  # hlit_i: latest hlit_i[0] from u_deflate/u_huff_tree/_05398_
  set_port_budget hlit_i 150 40
  # item_count_i: latest item_count_i[1] from u_deflate/u_huff_tree/gain114746
  set_port_budget item_count_i 270 40
  # item_rd_en_o: earliest required item_rd_en_o at u_deflate/u_huff_tree/u_pass/_09519_
  set_port_budget item_rd_en_o 270 10
  # item_rd_i: latest item_rd_i[0] from u_deflate/u_huff_tree/gain104215
  set_port_budget item_rd_i 360 60
  # item_rd_row_o: earliest required item_rd_row_o[2] at u_deflate/u_huff_tree/u_pass/_09535_
  set_port_budget item_rd_row_o 330 -20
  # rst_ni: latest rst_ni from u_deflate/u_huff_tree/gain123814
  set_port_budget rst_ni 380 100
  # start_i: latest start_i from u_deflate/u_huff_tree/_06262_
  set_port_budget start_i 270 70
  # word_addr_o: earliest required word_addr_o[3] at u_deflate/u_huff_tree/_05795_
  set_port_budget word_addr_o 480 10
  # word_o: earliest required word_o[18] at u_deflate/u_huff_tree/_05907_
  set_port_budget word_o 270 -20
  # word_valid_o: earliest required word_valid_o at u_deflate/u_huff_tree/_05495_
  set_port_budget word_valid_o 850 -10
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # item_count_i to item_rd_en_o 393 of 2460 ps, start_i to cl_rd_sym_o 296 of 2370 ps
}
dict set budget_sections abz_huff_pass {
  # body_bits_o: earliest required body_bits_o[3] at u_deflate/u_huff_tree/_05332_
  set_port_budget body_bits_o 910 20
  # cl_freq_o: earliest required cl_freq_o[46] at u_deflate/u_huff_tree/_06417_
  set_port_budget cl_freq_o 1050 60
  # code_rd_data_o: earliest required code_rd_data_o[37] at u_deflate/u_huff_tree/_09979_
  set_port_budget code_rd_data_o 90 10
  # code_rd_en_i: latest code_rd_en_i from u_deflate/u_huff_tree/_09464_
  set_port_budget code_rd_en_i 580 100
  # code_rd_pair_i: latest code_rd_pair_i[1] from u_deflate/u_huff_tree/_05205_
  set_port_budget code_rd_pair_i 140 50
  # dist_count_i: latest dist_count_i[4] from u_deflate/u_huff_tree/_05412_
  set_port_budget dist_count_i 250 50
  # dist_rd_len_i: latest dist_rd_len_i[7] from u_deflate/u_huff_tree/u_dist_build.u_rank/_7796_
  set_port_budget dist_rd_len_i 570 60
  # dist_rd_sym_o: earliest required dist_rd_sym_o[1] at u_deflate/u_huff_tree/gain72664
  set_port_budget dist_rd_sym_o 410 10
  # done_o: earliest required done_o at u_deflate/u_huff_tree/gain155242
  set_port_budget done_o 700 40
  # freq_dist_i: latest freq_dist_i[5] from u_deflate/u_huff_tree/gain160906
  set_port_budget freq_dist_i 140 50
  # freq_ll_i: latest freq_ll_i[3] from u_deflate/u_huff_tree/gain160833
  set_port_budget freq_ll_i 140 50
  # freq_sym_i: latest freq_sym_i[4] from u_deflate/u_huff_tree/gain84821
  set_port_budget freq_sym_i 390 50
  # freq_wr_i: latest freq_wr_i from u_deflate/u_huff_tree/gain121554
  set_port_budget freq_wr_i 210 80
  # item_count_o: earliest required item_count_o[1] at u_deflate/u_huff_tree/gain114746
  set_port_budget item_count_o 780 30
  # item_rd_en_i: latest item_rd_en_i from u_deflate/u_huff_tree/u_hdr/_12771_
  set_port_budget item_rd_en_i 730 70
  # item_rd_o: earliest required item_rd_o[11] at u_deflate/u_huff_tree/gain104225
  set_port_budget item_rd_o 970 30
  # item_rd_row_i: latest item_rd_row_i[6] from u_deflate/u_huff_tree/u_hdr/_12928_
  set_port_budget item_rd_row_i 390 60
  # ll_count_i: latest ll_count_i[9] from u_deflate/u_huff_tree/_10188_
  set_port_budget ll_count_i 390 50
  # ll_first_code_i: latest ll_first_code_i[208] from
  # u_deflate/u_huff_tree/u_ll_build.u_canon/first_code_o[208]$_DFF_P_
  set_port_budget ll_first_code_i 110 40
  # ll_rd_len_i: latest ll_rd_len_i[2] from u_deflate/u_huff_tree/u_ll_build.u_rank/_07405_
  set_port_budget ll_rd_len_i 630 70
  # ll_rd_sym_o: earliest required ll_rd_sym_o[2] at
  # u_deflate/u_huff_tree/u_ll_build.u_rank/g_rank_port[0].u_rank/_06541_
  set_port_budget ll_rd_sym_o 490 20
  # pairs_written_o: earliest required pairs_written_o[0] at u_deflate/u_huff_tree/_09435_
  set_port_budget pairs_written_o 620 30
  # rst_ni: latest rst_ni from u_deflate/u_huff_tree/gain123870
  set_port_budget rst_ni 380 100
  # start_i: latest start_i from u_deflate/u_huff_tree/_06240_
  set_port_budget start_i 380 100
}
dict set budget_sections abz_cmd_queue {
  # cfg_i: latest cfg_i[41] from u_cmd.u_regs/_10982_
  set_port_budget cfg_i 130 40
  # discard_i: latest discard_i from u_cmd.u_cpl/_18071_
  set_port_budget discard_i 740 70
  # dispatch_i: latest dispatch_i from u_cmd.u_dispatch/_12383_
  set_port_budget dispatch_i 1310 190
  # dispatch_ok_o: earliest required dispatch_ok_o at u_cmd.u_dispatch/_11981_
  set_port_budget dispatch_ok_o 1460 30
  # engine_enable_i: latest engine_enable_i from u_cmd.u_regs/_09762_
  set_port_budget engine_enable_i 130 50
  # evt_data_i: latest evt_data_i[4] from gain106246
  set_port_budget evt_data_i 340 60
  # evt_kind_i: latest evt_kind_i[0] from gain46501
  set_port_budget evt_kind_i 730 90
  # evt_valid_i: latest evt_valid_i from _38_
  set_port_budget evt_valid_i 740 70
  # fetch_done_i: latest fetch_done_i from u_cmd.u_fetch/_12782_
  set_port_budget fetch_done_i 530 80
  # fetch_err_i: latest fetch_err_i from u_cmd.u_fetch/_24545_
  set_port_budget fetch_err_i 330 60
  # fetch_idx_o: earliest required fetch_idx_o[2] at u_cmd.u_fetch/_14415_
  set_port_budget fetch_idx_o 840 50
  # fetch_issue_i: latest fetch_issue_i from u_cmd.u_fetch/_12811_
  set_port_budget fetch_issue_i 860 90
  # fetch_want_o: earliest required fetch_want_o at u_cmd.u_fetch/gain95904
  set_port_budget fetch_want_o 600 30
  # head_wait_i: latest head_wait_i from u_cmd.u_fetch/head_o[98]$_DFFE_PP_
  set_port_budget head_wait_i 110 40
  # irq_o: earliest required irq_o at u_cmd.u_regs/_18638_
  set_port_budget irq_o 250 20
  # jobs_i: latest jobs_i[0] from u_cmd.u_cpl/_14964_
  set_port_budget jobs_i 160 40
  # load_busy_i: latest load_busy_i from u_cmd.u_load/_14234_
  set_port_budget load_busy_i 290 70
  # rec_busy_i: latest rec_busy_i from u_cmd.u_cpl/_14959_
  set_port_budget rec_busy_i 130 40
  # rec_fail_i: latest rec_fail_i from u_cmd.u_cpl/_18059_
  set_port_budget rec_fail_i 690 120
  # rec_fail_slot_i: latest rec_fail_slot_i[14] from u_cmd.u_cpl/_18203_
  set_port_budget rec_fail_slot_i 580 100
  # rec_mode_o: earliest required rec_mode_o[1] at gain161889
  set_port_budget rec_mode_o 1710 40
  # rec_ok_i: latest rec_ok_i from u_cmd.u_cpl/_18048_
  set_port_budget rec_ok_i 570 100
  # resv_phase_o: earliest required resv_phase_o at u_cmd.u_dispatch/_21336_
  set_port_budget resv_phase_o 340 70
  # resv_slot_o: earliest required resv_slot_o[2] at u_cmd.u_dispatch/_12843_
  set_port_budget resv_slot_o 350 70
  # rst_ni: latest rst_ni from gain123013
  set_port_budget rst_ni 380 120
  # sq_next_o: earliest required sq_next_o[0] at u_cmd.u_dispatch/_12652_
  set_port_budget sq_next_o 340 70
  # stat_o: earliest required stat_o[122] at u_cmd.u_regs/_11195_
  set_port_budget stat_o 950 10
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # cfg_i to sq_next_o 188 of 2530 ps, engine_enable_i to dispatch_ok_o 78 of 1410 ps,
  # engine_enable_i to fetch_want_o 86 of 2270 ps, head_wait_i to dispatch_ok_o 8 of 1430 ps, jobs_i
  # to dispatch_ok_o 132 of 1380 ps, jobs_i to stat_o 187 of 1890 ps, load_busy_i to stat_o 103 of
  # 1760 ps
}
dict set budget_sections abz_cmd_fetch {
  # cfg_i: latest cfg_i[798] from u_cmd.u_regs/_10393_
  set_port_budget cfg_i 120 40
  # done_o: earliest required done_o[6] at u_cmd.g_queue[6].g_present.u_queue/_3035_
  set_port_budget done_o 360 10
  # err_o: earliest required err_o at u_cmd.g_queue[6].g_present.u_queue/_3036_
  set_port_budget err_o 360 40
  # head_o: earliest required head_o[2303] at gain161694
  set_port_budget head_o 1660 20
  # idle_o: earliest required idle_o at _36_
  set_port_budget idle_o 120 10
  # idx_i: latest idx_i[109] from u_cmd.g_queue[6].g_present.u_queue/_1894_
  set_port_budget idx_i 160 40
  # issue_o: earliest required issue_o[3] at u_cmd.g_queue[3].g_present.u_queue/_3356_
  set_port_budget issue_o 60 0
  # rst_ni: latest rst_ni from gain123209
  set_port_budget rst_ni 380 120
  # sqe_i: latest sqe_i[108] from gain152703
  set_port_budget sqe_i 140 40
  # sqe_ready_o: earliest required sqe_ready_o at u_dma_rd/g_sqe.u_sqe/_4695_
  set_port_budget sqe_ready_o 780 40
  # sqe_req_o: earliest required sqe_req_o[23] at u_dma_rd/g_sqe.u_sqe/_2947_
  set_port_budget sqe_req_o 690 0
  # sqe_req_ready_i: latest sqe_req_ready_i from u_dma_rd/g_sqe.u_sqe/_2958_
  set_port_budget sqe_req_ready_i 270 80
  # sqe_req_valid_o: earliest required sqe_req_valid_o at u_dma_rd/g_sqe.u_sqe/_2959_
  set_port_budget sqe_req_valid_o 530 50
  # sqe_valid_i: latest sqe_valid_i from u_dma_rd/g_sqe.u_sqe/_5193_
  set_port_budget sqe_valid_i 190 50
  # state_o: earliest required state_o[5] at u_cmd.u_load/_14395_
  set_port_budget state_o 280 0
  # state_req_addr_i: latest state_req_addr_i[39] from u_cmd.u_load/_08052_
  set_port_budget state_req_addr_i 240 40
  # state_req_ready_o: earliest required state_req_ready_o at gain68361
  set_port_budget state_req_ready_o 200 10
  # state_req_valid_i: latest state_req_valid_i from u_cmd.u_load/_08097_
  set_port_budget state_req_valid_i 200 60
  # state_valid_o: earliest required state_valid_o at u_cmd.u_load/_10087_
  set_port_budget state_valid_o 330 20
  # want_i: latest want_i[3] from u_cmd.g_queue[3].g_present.u_queue/_3343_
  set_port_budget want_i 330 60
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # sqe_i to done_o 192 of 2500 ps, sqe_i to err_o 210 of 2500 ps, sqe_i to state_o 21 of 2580 ps,
  # sqe_req_ready_i to state_req_ready_o 214 of 2530 ps, sqe_valid_i to done_o 193 of 2450 ps,
  # sqe_valid_i to state_valid_o 26 of 2480 ps, state_req_valid_i to state_req_ready_o 164 of 2600
  # ps, want_i to issue_o 452 of 2610 ps
}
dict set budget_sections abz_cmd_load {
  # busy_o: earliest required busy_o[2] at u_cmd.g_queue[2].g_present.u_queue/_2196_
  set_port_budget busy_o 910 40
  # comp_slot_o: earliest required comp_slot_o[250] at u_cmd.u_dispatch/_13045_
  set_port_budget comp_slot_o 230 0
  # decomp_slot_o: earliest required decomp_slot_o[252] at u_cmd.u_dispatch/_13013_
  set_port_budget decomp_slot_o 230 0
  # dispatch_ok_i: latest dispatch_ok_i[1] from u_cmd.g_queue[1].g_present.u_queue/_3347_
  set_port_budget dispatch_ok_i 300 50
  # failed_o: earliest required failed_o[4] at u_cmd.u_dispatch/_12211_
  set_port_budget failed_o 1410 50
  # head_i: latest head_i[1843] from gain161695
  set_port_budget head_i 140 40
  # idle_o: earliest required idle_o at gain122670
  set_port_budget idle_o 1000 20
  # ready_o: earliest required ready_o[2] at u_cmd.u_dispatch/_11981_
  set_port_budget ready_o 1450 70
  # req_addr_o: earliest required req_addr_o[28] at u_cmd.u_fetch/_15454_
  set_port_budget req_addr_o 160 0
  # req_ready_i: latest req_ready_i from gain68361
  set_port_budget req_ready_i 510 140
  # req_valid_o: earliest required req_valid_o at u_cmd.u_fetch/_12693_
  set_port_budget req_valid_o 380 10
  # rst_ni: latest rst_ni from gain123321
  set_port_budget rst_ni 380 100
  # state_i: latest state_i[108] from u_cmd.u_fetch/_25151_
  set_port_budget state_i 180 50
  # state_valid_i: latest state_valid_i from u_cmd.u_fetch/_24547_
  set_port_budget state_valid_i 340 50
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # head_i to failed_o 220 of 1450 ps, head_i to ready_o 170 of 1410 ps
}
dict set budget_sections abz_cmd_dispatch {
  # alloc_o: earliest required alloc_o[183] at gain12294
  set_port_budget alloc_o 540 10
  # alloc_valid_o: earliest required alloc_valid_o at u_cmd.u_cpl/_16099_
  set_port_budget alloc_valid_o 410 20
  # cdst_req_o: earliest required cdst_req_o[33] at u_dma_wr/u_cout/_24069_
  set_port_budget cdst_req_o 800 0
  # cdst_req_ready_i: latest cdst_req_ready_i from u_dma_wr/u_cout/_18472_
  set_port_budget cdst_req_ready_i 650 80
  # cdst_req_valid_o: earliest required cdst_req_valid_o at u_dma_wr/u_cout/_23953_
  set_port_budget cdst_req_valid_o 610 10
  # cjob_o: earliest required cjob_o[237] at u_verify/_8159_
  set_port_budget cjob_o 490 0
  # cjob_ready_i: latest cjob_ready_i from u_verify/_7348_
  set_port_budget cjob_ready_i 440 80
  # cjob_valid_o: earliest required cjob_valid_o at u_verify/_7384_
  set_port_budget cjob_valid_o 480 50
  # comp_slot_i: latest comp_slot_i[254] from u_cmd.u_load/_14481_
  set_port_budget comp_slot_i 140 40
  # csrc_req_o: earliest required csrc_req_o[8] at u_dma_rd/_1560_
  set_port_budget csrc_req_o 1100 0
  # csrc_req_ready_i: latest csrc_req_ready_i from u_dma_rd/u_csrc.u_walk/_3385_
  set_port_budget csrc_req_ready_i 520 70
  # csrc_req_valid_o: earliest required csrc_req_valid_o at u_dma_rd/_1566_
  set_port_budget csrc_req_valid_o 1020 10
  # ddst_req_o: earliest required ddst_req_o[33] at u_dma_wr/g_dout.u_dout/_24115_
  set_port_budget ddst_req_o 800 0
  # ddst_req_ready_i: latest ddst_req_ready_i from u_dma_wr/g_dout.u_dout/_18449_
  set_port_budget ddst_req_ready_i 640 70
  # ddst_req_valid_o: earliest required ddst_req_valid_o at u_dma_wr/g_dout.u_dout/_23999_
  set_port_budget ddst_req_valid_o 610 10
  # decomp_slot_i: latest decomp_slot_i[254] from u_cmd.u_load/_14486_
  set_port_budget decomp_slot_i 160 40
  # dispatch_o: earliest required dispatch_o[7] at u_cmd.g_queue[7].g_present.u_queue/_2190_
  set_port_budget dispatch_o 420 20
  # dispatch_ok_i: latest dispatch_ok_i[1] from u_cmd.g_queue[1].g_present.u_queue/_3347_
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
  # head_i: latest head_i[1843] from gain161695
  set_port_budget head_i 140 40
  # idle_o: earliest required idle_o at _37_
  set_port_budget idle_o 80 0
  # load_failed_i: latest load_failed_i[7] from u_cmd.u_load/_14304_
  set_port_budget load_failed_i 360 90
  # load_ready_i: latest load_ready_i[7] from u_cmd.u_load/_14302_
  set_port_budget load_ready_i 330 80
  # resv_phase_i: latest resv_phase_i[6] from u_cmd.g_queue[6].g_present.u_queue/_1726_
  set_port_budget resv_phase_i 120 40
  # resv_slot_i: latest resv_slot_i[96] from u_cmd.g_queue[6].g_present.u_queue/_1813_
  set_port_budget resv_slot_i 180 40
  # rst_ni: latest rst_ni from gain123209
  set_port_budget rst_ni 380 120
  # sq_next_i: latest sq_next_i[110] from u_cmd.g_queue[6].g_present.u_queue/_1914_
  set_port_budget sq_next_i 640 60
  # tags_free_i: latest tags_free_i[0] from gain161764
  set_port_budget tags_free_i 130 40
  # weight_i: latest weight_i[21] from u_cmd.u_regs/_10646_
  set_port_budget weight_i 120 40
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # head_i to alloc_o 316 of 2320 ps, tags_free_i to alloc_o 1088 of 2330 ps, tags_free_i to
  # alloc_valid_o 420 of 2460 ps, tags_free_i to dispatch_o 1007 of 2450 ps
}
dict set budget_sections abz_cmd_cpl {
  # alloc_i: latest alloc_i[3] from u_cmd.u_dispatch/_21613_
  set_port_budget alloc_i 1390 60
  # alloc_valid_i: latest alloc_valid_i from gain36269
  set_port_budget alloc_valid_i 780 170
  # cctx_done_i: latest cctx_done_i[42] from u_dma_wr/g_cctx.u_cctx.u_chan/_11984_
  set_port_budget cctx_done_i 130 40
  # cctx_done_ready_o: earliest required cctx_done_ready_o at gain150874
  set_port_budget cctx_done_ready_o 1000 0
  # cctx_done_valid_i: latest cctx_done_valid_i from u_dma_wr/g_cctx.u_cctx.u_chan/_11973_
  set_port_budget cctx_done_valid_i 140 50
  # cdone_i: latest cdone_i[261] from u_verify/_3968_
  set_port_budget cdone_i 860 70
  # cdone_ready_o: earliest required cdone_ready_o at u_verify/_7335_
  set_port_budget cdone_ready_o 370 10
  # cdone_valid_i: latest cdone_valid_i from u_verify/_7330_
  set_port_budget cdone_valid_i 700 60
  # cfg_i: latest cfg_i[1250] from u_cmd.u_regs/_09838_
  set_port_budget cfg_i 120 40
  # cwr_done_i: latest cwr_done_i[36] from u_dma_wr/u_cout/_11956_
  set_port_budget cwr_done_i 130 40
  # cwr_done_ready_o: earliest required cwr_done_ready_o at u_dma_wr/u_cout/_17797_
  set_port_budget cwr_done_ready_o 340 -10
  # cwr_done_valid_i: latest cwr_done_valid_i from u_dma_wr/u_cout/_11950_
  set_port_budget cwr_done_valid_i 140 50
  # dctx_done_i: latest dctx_done_i[43] from u_dma_wr/g_dctx.u_dctx.u_chan/_11972_
  set_port_budget dctx_done_i 120 40
  # dctx_done_ready_o: earliest required dctx_done_ready_o at u_dma_wr/g_dctx.u_dctx.u_chan/_17832_
  set_port_budget dctx_done_ready_o 400 -10
  # dctx_done_valid_i: latest dctx_done_valid_i from u_dma_wr/g_dctx.u_dctx.u_chan/_11973_
  set_port_budget dctx_done_valid_i 140 50
  # ddone_i: latest ddone_i[251] from u_verify/_7910_
  set_port_budget ddone_i 410 60
  # ddone_ready_o: earliest required ddone_ready_o at u_verify/_3256_
  set_port_budget ddone_ready_o 250 20
  # ddone_valid_i: latest ddone_valid_i from u_verify/_7329_
  set_port_budget ddone_valid_i 300 60
  # discard_o: earliest required discard_o[2] at u_cmd.g_queue[2].g_present.u_queue/_3181_
  set_port_budget discard_o 360 10
  # dwr_done_i: latest dwr_done_i[31] from u_dma_wr/g_dout.u_dout/_11974_
  set_port_budget dwr_done_i 120 40
  # dwr_done_ready_o: earliest required dwr_done_ready_o at u_dma_wr/g_dout.u_dout/_17832_
  set_port_budget dwr_done_ready_o 400 -10
  # dwr_done_valid_i: latest dwr_done_valid_i from u_dma_wr/g_dout.u_dout/_11973_
  set_port_budget dwr_done_valid_i 140 50
  # idle_o: earliest required idle_o at _36_
  set_port_budget idle_o 120 10
  # jobs_o: earliest required jobs_o[13] at u_cmd.g_queue[2].g_present.u_queue/_3345_
  set_port_budget jobs_o 1620 60
  # rec_busy_o: earliest required rec_busy_o[0] at u_cmd.g_queue[0].g_present.u_queue/_2412_
  set_port_budget rec_busy_o 720 120
  # rec_done_i: latest rec_done_i[40] from u_dma_wr/g_rec.u_rec/_11982_
  set_port_budget rec_done_i 120 40
  # rec_done_ready_o: earliest required rec_done_ready_o at u_dma_wr/g_rec.u_rec/_17832_
  set_port_budget rec_done_ready_o 400 -10
  # rec_done_valid_i: latest rec_done_valid_i from u_dma_wr/g_rec.u_rec/_11973_
  set_port_budget rec_done_valid_i 130 50
  # rec_fail_o: earliest required rec_fail_o[6] at u_cmd.g_queue[6].g_present.u_queue/_3077_
  set_port_budget rec_fail_o 300 40
  # rec_fail_slot_o: earliest required rec_fail_slot_o[8] at
  # u_cmd.g_queue[7].g_present.u_queue/_3123_
  set_port_budget rec_fail_slot_o 160 40
  # rec_mode_i: latest rec_mode_i[12] from u_cmd.g_queue[6].g_present.u_queue/_1966_
  set_port_budget rec_mode_i 230 40
  # rec_o: earliest required rec_o[8] at u_dma_wr/g_rec.u_rec/_18077_
  set_port_budget rec_o 590 0
  # rec_ok_o: earliest required rec_ok_o[1] at u_cmd.g_queue[1].g_present.u_queue/_2087_
  set_port_budget rec_ok_o 770 60
  # rec_ready_i: latest rec_ready_i from u_dma_wr/g_rec.u_rec/_23996_
  set_port_budget rec_ready_i 1050 70
  # rec_req_o: earliest required rec_req_o[66] at u_dma_wr/g_rec.u_rec/_24148_
  set_port_budget rec_req_o 130 0
  # rec_req_ready_i: latest rec_req_ready_i from u_dma_wr/g_rec.u_rec/_18449_
  set_port_budget rec_req_ready_i 210 60
  # rec_req_valid_o: earliest required rec_req_valid_o at u_dma_wr/g_rec.u_rec/_18544_
  set_port_budget rec_req_valid_o 350 10
  # rec_valid_o: earliest required rec_valid_o at u_dma_wr/g_rec.u_rec/_17985_
  set_port_budget rec_valid_o 860 40
  # rst_ni: latest rst_ni from gain123095
  set_port_budget rst_ni 380 120
  # tags_free_o: earliest required tags_free_o[1] at gain161760
  set_port_budget tags_free_o 1760 30
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # rec_done_i to discard_o 603 of 2520 ps, rec_done_i to rec_fail_o 560 of 2580 ps, rec_done_i to
  # rec_fail_slot_o 438 of 2720 ps, rec_done_i to rec_ok_o 459 of 2110 ps
}
dict set budget_sections abz_cmd_regs {
  # axi_idle_i: latest axi_idle_i from _23_
  set_port_budget axi_idle_i 670 70
  # ecc_corr_cnt_i: latest ecc_corr_cnt_i[89] from u_integrity/_1053_
  set_port_budget ecc_corr_cnt_i 150 40
  # ecc_inj_arm_o: earliest required ecc_inj_arm_o[6] at u_integrity/_1835_
  set_port_budget ecc_inj_arm_o 80 0
  # ecc_inj_dual_o: earliest required ecc_inj_dual_o at u_integrity/_1825_
  set_port_budget ecc_inj_dual_o 90 0
  # ecc_uncorr_cnt_i: latest ecc_uncorr_cnt_i[8] from u_integrity/_1034_
  set_port_budget ecc_uncorr_cnt_i 160 40
  # engine_enable_o: earliest required engine_enable_o at u_cmd.g_queue[2].g_present.u_queue/_3344_
  set_port_budget engine_enable_o 1580 10
  # irq_i: latest irq_i[3] from u_cmd.g_queue[3].g_present.u_queue/_1721_
  set_port_budget irq_i 100 40
  # q_cfg_o: earliest required q_cfg_o[202] at u_cmd.u_dispatch/_11867_
  set_port_budget q_cfg_o 1300 10
  # q_stat_i: latest q_stat_i[982] from u_cmd.g_queue[7].g_present.u_queue/_3458_
  set_port_budget q_stat_i 390 40
  # quiescent_i: latest quiescent_i from _22_
  set_port_budget quiescent_i 100 40
  # reg_evt_o: earliest required reg_evt_o[1] at gain122630
  set_port_budget reg_evt_o 850 20
  # rst_ni: latest rst_ni from gain123321
  set_port_budget rst_ni 380 100
  # s_axil_araddr_i, s_axil_arready_o, s_axil_arvalid_i, s_axil_awaddr_i, s_axil_awready_o,
  # s_axil_awvalid_i, s_axil_bready_i, s_axil_bresp_o, s_axil_bvalid_o, s_axil_rdata_o,
  # s_axil_rready_i, s_axil_rresp_o, s_axil_rvalid_o, s_axil_wdata_i, s_axil_wready_o,
  # s_axil_wstrb_i, s_axil_wvalid_i meet only engine ports or constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # q_stat_i to reg_evt_o 395 of 1760 ps
}
dict set budget_sections {abz_rr_arb N 8} {
  # advance_i: latest advance_i from u_dma_rd/gain26313
  set_port_budget advance_i 1200 110
  # gnt_idx_o: earliest required gnt_idx_o[1] at u_dma_rd/_1875_
  set_port_budget gnt_idx_o 390 50
  # gnt_o: earliest required gnt_o[1] at u_dma_rd/_1819_
  set_port_budget gnt_o 720 30
  # req_i: latest req_i[7] from u_dma_rd/_1862_
  set_port_budget req_i 950 70
  # rst_ni: latest rst_ni from u_dma_rd/gain126086
  set_port_budget rst_ni 380 160
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # req_i to gnt_idx_o 385 of 1660 ps, req_i to gnt_o 491 of 1330 ps
}
dict set budget_sections abz_dma_rd_chan {
  # ar_gnt_i: latest ar_gnt_i from u_dma_rd/_1819_
  set_port_budget ar_gnt_i 1410 120
  # ar_o: earliest required ar_o[0] at u_dma_rd/_1911_
  set_port_budget ar_o 200 30
  # ar_req_o: earliest required ar_req_o at u_dma_rd/gain37081
  set_port_budget ar_req_o 1210 60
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
  set_port_budget idle_o 350 40
  # out_o: earliest required out_o[11] at gain152509
  set_port_budget out_o 550 10
  # out_ready_i: latest out_ready_i from u_verify/_7361_
  set_port_budget out_ready_i 320 50
  # out_valid_o: earliest required out_valid_o at u_verify/_7355_
  set_port_budget out_valid_o 500 20
  # r_data_i: latest r_data_i[255] from u_dma_rd/gain162224
  set_port_budget r_data_i 1110 130
  # r_valid_i: latest r_valid_i from u_dma_rd/_1872_
  set_port_budget r_valid_i 1150 80
  # rst_ni: latest rst_ni from u_dma_rd/gain126086
  set_port_budget rst_ni 380 120
  # abort_i, r_err_i meet only engine ports or constants, so the default budget stays
}
dict set budget_sections {abz_dma_rd_chan DataDepth 8 InfoDepth 8} {
  # ar_gnt_i: latest ar_gnt_i from u_dma_rd/_1820_
  set_port_budget ar_gnt_i 1330 110
  # ar_o: earliest required ar_o[1] at u_dma_rd/_3053_
  set_port_budget ar_o 200 30
  # ar_req_o: earliest required ar_req_o at u_dma_rd/u_arb/_276_
  set_port_budget ar_req_o 1150 40
  # ext_i: latest ext_i[15] from u_cmd.u_fetch/_12603_
  set_port_budget ext_i 120 40
  # ext_ready_o: earliest required ext_ready_o at u_cmd.u_fetch/_12694_
  set_port_budget ext_ready_o 400 20
  # ext_valid_i: latest ext_valid_i from u_cmd.u_fetch/_12604_
  set_port_budget ext_valid_i 140 50
  # idle_o: earliest required idle_o at u_dma_rd/_3038_
  set_port_budget idle_o 340 40
  # out_o: earliest required out_o[185] at gain152651
  set_port_budget out_o 940 0
  # out_ready_i: latest out_ready_i from u_cmd.u_fetch/_12599_
  set_port_budget out_ready_i 120 40
  # out_valid_o: earliest required out_valid_o at u_cmd.u_fetch/_12682_
  set_port_budget out_valid_o 550 30
  # r_data_i: latest r_data_i[255] from u_dma_rd/gain162226
  set_port_budget r_data_i 1080 130
  # r_err_i: latest r_err_i from u_dma_rd/gain161973
  set_port_budget r_err_i 1080 130
  # r_valid_i: latest r_valid_i from u_dma_rd/_1873_
  set_port_budget r_valid_i 1150 80
  # rst_ni: latest rst_ni from u_dma_rd/gain126081
  set_port_budget rst_ni 380 140
  # abort_i, ext_abandon_o, ext_dict_i meet only engine ports or constants, so the default budget
  # stays
}
dict set budget_sections {abz_dma_rd_chan DataDepth 32 InfoDepth 16 ReadErr ErrDictRead} {
  # ar_gnt_i: latest ar_gnt_i from u_dma_rd/gain7920
  set_port_budget ar_gnt_i 1460 100
  # ar_o: earliest required ar_o[1] at u_dma_rd/gain51672
  set_port_budget ar_o 260 30
  # ar_req_o: earliest required ar_req_o at u_dma_rd/_1821_
  set_port_budget ar_req_o 1170 50
  # ext_i: latest ext_i[24] from u_inflate/_11765_
  set_port_budget ext_i 120 40
  # ext_ready_o: earliest required ext_ready_o at u_inflate/_23650_
  set_port_budget ext_ready_o 70 -10
  # ext_valid_i: latest ext_valid_i from u_inflate/_11767_
  set_port_budget ext_valid_i 110 40
  # idle_o: earliest required idle_o at u_dma_rd/_3038_
  set_port_budget idle_o 350 40
  # out_o: earliest required out_o[10] at gain154056
  set_port_budget out_o 1100 20
  # out_ready_i: latest out_ready_i from u_inflate/u_copy/_23059_
  set_port_budget out_ready_i 660 90
  # out_valid_o: earliest required out_valid_o at u_inflate/u_copy/_15435_
  set_port_budget out_valid_o 860 10
  # r_data_i: latest r_data_i[255] from u_dma_rd/gain162224
  set_port_budget r_data_i 1110 140
  # r_err_i: latest r_err_i from u_dma_rd/gain161974
  set_port_budget r_err_i 1080 130
  # r_valid_i: latest r_valid_i from u_dma_rd/_3079_
  set_port_budget r_valid_i 1150 90
  # rst_ni: latest rst_ni from u_dma_rd/gain125983
  set_port_budget rst_ni 380 120
  # abort_i, ext_abandon_o, ext_dict_i meet only engine ports or constants, so the default budget
  # stays
}
dict set budget_sections abz_dma_rd_pack {
  # err_abort_o: earliest required err_abort_o at u_dma_rd/g_sqe.u_sqe/_5215_
  set_port_budget err_abort_o 160 10
  # flush_i: latest flush_i from u_dma_rd/u_csrc.u_walk/u_list/_5262_
  set_port_budget flush_i 1020 60
  # idle_o: earliest required idle_o at u_dma_rd/g_dsrc.u_ddict/_7284_
  set_port_budget idle_o 470 50
  # item_i: latest item_i[16] from u_dma_rd/u_csrc.u_data/gain152542
  set_port_budget item_i 140 40
  # item_ready_o: earliest required item_ready_o at u_dma_rd/g_dsrc.u_dsrc.u_data/_2511_
  set_port_budget item_ready_o 700 0
  # item_valid_i: latest item_valid_i from u_dma_rd/u_csrc.u_walk/u_list/_2750_
  set_port_budget item_valid_i 140 40
  # job_done_o: earliest required job_done_o at u_dma_rd/u_csrc.u_walk/u_list/_3096_
  set_port_budget job_done_o 520 0
  # out_o: earliest required out_o[10] at gain154056
  set_port_budget out_o 1100 0
  # out_ready_i: latest out_ready_i from u_dma_rd/g_dsrc.u_ddict/_6310_
  set_port_budget out_ready_i 720 50
  # out_valid_o: earliest required out_valid_o at u_dma_rd/g_dsrc.u_ddict/_7281_
  set_port_budget out_valid_o 900 10
  # rst_ni: latest rst_ni from u_dma_rd/u_csrc.u_data/gain126105
  set_port_budget rst_ni 380 160
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # item_i to err_abort_o 245 of 2700 ps, item_i to item_ready_o 356 of 2160 ps, item_i to
  # job_done_o 111 of 2340 ps, item_valid_i to err_abort_o 165 of 2700 ps, item_valid_i to
  # job_done_o 96 of 2340 ps, out_ready_i to err_abort_o 187 of 2120 ps, out_ready_i to job_done_o
  # 118 of 1760 ps
}
dict set budget_sections abz_dma_sg_walk {
  # ar_gnt_i: latest ar_gnt_i from u_dma_rd/_1815_
  set_port_budget ar_gnt_i 1370 100
  # ar_o: earliest required ar_o[1] at u_dma_rd/_3047_
  set_port_budget ar_o 190 30
  # ar_req_o: earliest required ar_req_o at u_dma_rd/u_arb/_279_
  set_port_budget ar_req_o 1180 30
  # ext_o: earliest required ext_o[16] at u_dma_rd/_1757_
  set_port_budget ext_o 800 -20
  # ext_ready_i: latest ext_ready_i from u_dma_wr/u_cout/_23952_
  set_port_budget ext_ready_i 410 70
  # ext_valid_o: earliest required ext_valid_o at u_dma_rd/_3080_
  set_port_budget ext_valid_o 640 20
  # idle_o: earliest required idle_o at u_dma_rd/_3039_
  set_port_budget idle_o 340 20
  # r_data_i: latest r_data_i[254] from u_dma_rd/gain162229
  set_port_budget r_data_i 1080 130
  # r_err_i: latest r_err_i from u_dma_rd/gain161973
  set_port_budget r_err_i 1080 130
  # r_valid_i: latest r_valid_i from u_dma_rd/_1870_
  set_port_budget r_valid_i 1150 80
  # req_i: latest req_i[47] from u_cmd.u_dispatch/_21873_
  set_port_budget req_i 160 40
  # req_ready_o: earliest required req_ready_o at u_dma_wr/u_cout/_18471_
  set_port_budget req_ready_o 350 -10
  # req_valid_i: latest req_valid_i from u_dma_rd/_3084_
  set_port_budget req_valid_i 400 40
  # rst_ni: latest rst_ni from u_dma_rd/gain126106
  set_port_budget rst_ni 380 120
  # stop_i: latest stop_i from u_dma_rd/g_dsrc.u_dsrc.u_data/_4227_
  set_port_budget stop_i 340 50
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # ext_ready_i to req_ready_o 142 of 2240 ps, req_i to req_ready_o 300 of 2490 ps
}
dict set budget_sections abz_dma_wr_chan {
  # aw_drop_o: earliest required aw_drop_o at u_dma_wr/gain98656
  set_port_budget aw_drop_o 1060 20
  # aw_gnt_i: latest aw_gnt_i from u_dma_wr/u_arb/_282_
  set_port_budget aw_gnt_i 1530 90
  # aw_o: earliest required aw_o[1] at u_dma_wr/_15533_
  set_port_budget aw_o 290 20
  # aw_req_o: earliest required aw_req_o at u_dma_wr/_14571_
  set_port_budget aw_req_o 960 60
  # b_err_i: latest b_err_i from u_dma_wr/gain162743
  set_port_budget b_err_i 1090 130
  # b_valid_i: latest b_valid_i from u_dma_wr/_14563_
  set_port_budget b_valid_i 1150 50
  # done_o: earliest required done_o[41] at u_cmd.u_cpl/_16115_
  set_port_budget done_o 1240 10
  # done_ready_i: latest done_ready_i from u_cmd.u_cpl/_29870_
  set_port_budget done_ready_i 220 70
  # done_valid_o: earliest required done_valid_o at u_cmd.u_cpl/_16299_
  set_port_budget done_valid_o 970 40
  # ext_i: latest ext_i[0] from u_dma_rd/g_dst_walks.u_cdst_walk/ext_o[0]$_SDFFCE_PP0P_
  set_port_budget ext_i 110 40
  # ext_ready_o: earliest required ext_ready_o at u_dma_rd/g_dst_walks.u_cdst_walk/_1949_
  set_port_budget ext_ready_o 650 -10
  # ext_valid_i: latest ext_valid_i from u_dma_wr/_07850_
  set_port_budget ext_valid_i 270 40
  # idle_o: earliest required idle_o at u_dma_wr/_15596_
  set_port_budget idle_o 340 20
  # in_i: latest in_i[107] from u_cmd.u_cpl/_17639_
  set_port_budget in_i 790 40
  # in_ready_o: earliest required in_ready_o at u_deflate/u_lz_match/u_save/_14238_
  set_port_budget in_ready_o 500 0
  # in_valid_i: latest in_valid_i from u_verify/_7341_
  set_port_budget in_valid_i 530 40
  # req_i: latest req_i[30] from u_dma_wr/_13341_
  set_port_budget req_i 450 40
  # req_ready_o: earliest required req_ready_o at gain98886
  set_port_budget req_ready_o 320 0
  # req_valid_i: latest req_valid_i from u_inflate/u_copy/u_save/_12074_
  set_port_budget req_valid_i 200 40
  # rst_ni: latest rst_ni from u_dma_wr/gain126245
  set_port_budget rst_ni 380 120
  # w_o: earliest required w_o[38] at u_dma_wr/_11480_
  set_port_budget w_o 280 20
  # w_ready_i: latest w_ready_i from u_dma_wr/_14550_
  set_port_budget w_ready_i 550 80
  # w_valid_o: earliest required w_valid_o at u_dma_wr/_08232_
  set_port_budget w_valid_o 520 60
  # walk_o: earliest required walk_o[57] at u_dma_wr/_12398_
  set_port_budget walk_o 770 0
  # walk_ready_i: latest walk_ready_i from u_dma_rd/g_dst_walks.u_ddst_walk/_3385_
  set_port_budget walk_ready_i 580 30
  # walk_valid_o: earliest required walk_valid_o at u_dma_rd/g_dst_walks.u_cdst_walk/_2010_
  set_port_budget walk_valid_o 570 10
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # in_i to in_ready_o 812 of 1710 ps, req_i to walk_o 21 of 1780 ps, req_valid_i to req_ready_o 100
  # of 2480 ps, req_valid_i to walk_valid_o 22 of 2230 ps, walk_ready_i to req_ready_o 100 of 2100
  # ps
}
dict set budget_sections abz_dma_wr {
  # cctx_done_o: earliest required cctx_done_o[32] at u_cmd.u_cpl/_29725_
  set_port_budget cctx_done_o 350 20
  # cctx_done_ready_i: latest cctx_done_ready_i from gain150874
  set_port_budget cctx_done_ready_i 190 70
  # cctx_done_valid_o: earliest required cctx_done_valid_o at u_cmd.u_cpl/_29367_
  set_port_budget cctx_done_valid_o 320 40
  # cctx_i: latest cctx_i[14] from u_deflate/u_lz_match/u_save/_12689_
  set_port_budget cctx_i 130 40
  # cctx_ready_o: earliest required cctx_ready_o at u_deflate/u_lz_match/u_save/_14238_
  set_port_budget cctx_ready_o 500 0
  # cctx_req_i: latest cctx_req_i[9] from u_deflate/u_lz_match/u_save/_12985_
  set_port_budget cctx_req_i 190 40
  # cctx_req_ready_o: earliest required cctx_req_ready_o at gain109032
  set_port_budget cctx_req_ready_o 130 10
  # cctx_req_valid_i: latest cctx_req_valid_i from u_deflate/u_lz_match/u_save/_12693_
  set_port_budget cctx_req_valid_i 120 40
  # cctx_valid_i: latest cctx_valid_i from u_deflate/u_lz_match/u_save/_12698_
  set_port_budget cctx_valid_i 120 40
  # cdst_ext_i: latest cdst_ext_i[0] from u_dma_rd/g_dst_walks.u_cdst_walk/ext_o[0]$_SDFFCE_PP0P_
  set_port_budget cdst_ext_i 110 40
  # cdst_ext_ready_o: earliest required cdst_ext_ready_o at u_dma_rd/g_dst_walks.u_cdst_walk/_1949_
  set_port_budget cdst_ext_ready_o 650 50
  # cdst_ext_valid_i: latest cdst_ext_valid_i from u_dma_rd/g_dst_walks.u_cdst_walk/_3375_
  set_port_budget cdst_ext_valid_i 130 40
  # cdst_req_i: latest cdst_req_i[116] from u_cmd.u_dispatch/_10733_
  set_port_budget cdst_req_i 110 40
  # cdst_req_ready_o: earliest required cdst_req_ready_o at u_cmd.u_dispatch/_21371_
  set_port_budget cdst_req_ready_o 70 0
  # cdst_req_valid_i: latest cdst_req_valid_i from u_cmd.u_dispatch/_10750_
  set_port_budget cdst_req_valid_i 130 50
  # cdst_walk_o: earliest required cdst_walk_o[33] at u_dma_rd/g_dst_walks.u_cdst_walk/_1990_
  set_port_budget cdst_walk_o 760 0
  # cdst_walk_ready_i: latest cdst_walk_ready_i from u_dma_rd/g_dst_walks.u_cdst_walk/_3385_
  set_port_budget cdst_walk_ready_i 570 70
  # cdst_walk_valid_o: earliest required cdst_walk_valid_o at
  # u_dma_rd/g_dst_walks.u_cdst_walk/_2010_
  set_port_budget cdst_walk_valid_o 570 10
  # cout_i: latest cout_i[10] from u_verify/_7398_
  set_port_budget cout_i 200 80
  # cout_ready_o: earliest required cout_ready_o at u_verify/_7343_
  set_port_budget cout_ready_o 460 20
  # cout_valid_i: latest cout_valid_i from u_verify/_7341_
  set_port_budget cout_valid_i 530 80
  # cwr_done_o: earliest required cwr_done_o[32] at u_cmd.u_cpl/_25354_
  set_port_budget cwr_done_o 420 10
  # cwr_done_ready_i: latest cwr_done_ready_i from u_cmd.u_cpl/_29870_
  set_port_budget cwr_done_ready_i 220 90
  # cwr_done_valid_o: earliest required cwr_done_valid_o at u_cmd.u_cpl/_25320_
  set_port_budget cwr_done_valid_o 350 60
  # dctx_done_o: earliest required dctx_done_o[32] at u_cmd.u_cpl/_29722_
  set_port_budget dctx_done_o 350 20
  # dctx_done_ready_i: latest dctx_done_ready_i from u_cmd.u_cpl/_29871_
  set_port_budget dctx_done_ready_i 220 90
  # dctx_done_valid_o: earliest required dctx_done_valid_o at u_cmd.u_cpl/_29371_
  set_port_budget dctx_done_valid_o 320 50
  # dctx_i: latest dctx_i[269] from u_inflate/u_copy/u_save/_12179_
  set_port_budget dctx_i 380 50
  # dctx_ready_o: earliest required dctx_ready_o at u_inflate/u_copy/u_save/_11751_
  set_port_budget dctx_ready_o 170 20
  # dctx_req_i: latest dctx_req_i[1] from u_inflate/u_copy/u_save/_22884_
  set_port_budget dctx_req_i 170 40
  # dctx_req_ready_o: earliest required dctx_req_ready_o at gain98886
  set_port_budget dctx_req_ready_o 320 20
  # dctx_req_valid_i: latest dctx_req_valid_i from u_inflate/u_copy/u_save/_12074_
  set_port_budget dctx_req_valid_i 200 60
  # dctx_valid_i: latest dctx_valid_i from u_inflate/u_copy/u_save/_22863_
  set_port_budget dctx_valid_i 170 50
  # ddst_ext_i: latest ddst_ext_i[31] from u_dma_rd/g_dst_walks.u_ddst_walk/ext_o[31]$_DFFE_PP_
  set_port_budget ddst_ext_i 110 40
  # ddst_ext_ready_o: earliest required ddst_ext_ready_o at u_dma_rd/g_dst_walks.u_ddst_walk/_1949_
  set_port_budget ddst_ext_ready_o 650 50
  # ddst_ext_valid_i: latest ddst_ext_valid_i from u_dma_rd/g_dst_walks.u_ddst_walk/_3375_
  set_port_budget ddst_ext_valid_i 130 40
  # ddst_req_i: latest ddst_req_i[116] from u_cmd.u_dispatch/_10709_
  set_port_budget ddst_req_i 110 40
  # ddst_req_ready_o: earliest required ddst_req_ready_o at u_cmd.u_dispatch/_21549_
  set_port_budget ddst_req_ready_o 70 0
  # ddst_req_valid_i: latest ddst_req_valid_i from u_cmd.u_dispatch/_10726_
  set_port_budget ddst_req_valid_i 130 40
  # ddst_walk_o: earliest required ddst_walk_o[33] at u_dma_rd/g_dst_walks.u_ddst_walk/_1990_
  set_port_budget ddst_walk_o 760 0
  # ddst_walk_ready_i: latest ddst_walk_ready_i from u_dma_rd/g_dst_walks.u_ddst_walk/_3385_
  set_port_budget ddst_walk_ready_i 580 70
  # ddst_walk_valid_o: earliest required ddst_walk_valid_o at
  # u_dma_rd/g_dst_walks.u_ddst_walk/_2010_
  set_port_budget ddst_walk_valid_o 570 10
  # dout_i: latest dout_i[259] from u_verify/_8540_
  set_port_budget dout_i 380 60
  # dout_ready_o: earliest required dout_ready_o at u_verify/_3220_
  set_port_budget dout_ready_o 250 30
  # dout_valid_i: latest dout_valid_i from u_verify/_7373_
  set_port_budget dout_valid_i 290 70
  # dwr_done_o: earliest required dwr_done_o[32] at u_cmd.u_cpl/_26883_
  set_port_budget dwr_done_o 340 10
  # dwr_done_ready_i: latest dwr_done_ready_i from u_cmd.u_cpl/_29873_
  set_port_budget dwr_done_ready_i 220 90
  # dwr_done_valid_o: earliest required dwr_done_valid_o at u_cmd.u_cpl/_26848_
  set_port_budget dwr_done_valid_o 350 70
  # rec_done_o: earliest required rec_done_o[41] at u_cmd.u_cpl/_16115_
  set_port_budget rec_done_o 1240 60
  # rec_done_ready_i: latest rec_done_ready_i from u_cmd.u_cpl/_29874_
  set_port_budget rec_done_ready_i 220 90
  # rec_done_valid_o: earliest required rec_done_valid_o at u_cmd.u_cpl/_16299_
  set_port_budget rec_done_valid_o 970 40
  # rec_i: latest rec_i[107] from u_cmd.u_cpl/_17639_
  set_port_budget rec_i 790 50
  # rec_ready_o: earliest required rec_ready_o at u_cmd.u_cpl/_28815_
  set_port_budget rec_ready_o 120 10
  # rec_req_i: latest rec_req_i[69] from u_cmd.u_cpl/_14913_
  set_port_budget rec_req_i 110 40
  # rec_req_ready_o: earliest required rec_req_ready_o at u_cmd.u_cpl/_28852_
  set_port_budget rec_req_ready_o 70 0
  # rec_req_valid_i: latest rec_req_valid_i from u_cmd.u_cpl/_14891_
  set_port_budget rec_req_valid_i 120 40
  # rec_valid_i: latest rec_valid_i from u_cmd.u_cpl/_28774_
  set_port_budget rec_valid_i 330 50
  # rst_ni: latest rst_ni from gain126270
  set_port_budget rst_ni 380 120
  # wr_idle_o: earliest required wr_idle_o at _23_
  set_port_budget wr_idle_o 280 10
  # m_axi_awaddr_o, m_axi_awburst_o, m_axi_awid_o, m_axi_awlen_o, m_axi_awready_i, m_axi_awsize_o,
  # m_axi_awvalid_o, m_axi_bid_i, m_axi_bready_o, m_axi_bresp_i, m_axi_bvalid_i, m_axi_wdata_o,
  # m_axi_wlast_o, m_axi_wready_i, m_axi_wstrb_o, m_axi_wvalid_o meet only engine ports or
  # constants, so the default budget stays
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # cctx_i to cctx_ready_o 774 of 2370 ps, cctx_req_valid_i to cctx_req_ready_o 77 of 2750 ps,
  # cdst_req_i to cdst_walk_o 21 of 2130 ps, cdst_req_valid_i to cdst_req_ready_o 100 of 2800 ps,
  # cdst_req_valid_i to cdst_walk_valid_o 22 of 2300 ps, cdst_walk_ready_i to cdst_req_ready_o 100
  # of 2360 ps, cout_i to cout_ready_o 812 of 2340 ps, dctx_i to dctx_ready_o 774 of 2450 ps,
  # dctx_req_valid_i to dctx_req_ready_o 77 of 2480 ps, ddst_req_i to ddst_walk_o 21 of 2130 ps,
  # ddst_req_valid_i to ddst_req_ready_o 77 of 2800 ps, ddst_req_valid_i to ddst_walk_valid_o 22 of
  # 2300 ps, ddst_walk_ready_i to ddst_req_ready_o 77 of 2350 ps, dout_i to dout_ready_o 774 of 2370
  # ps, rec_i to rec_ready_o 774 of 2090 ps, rec_req_valid_i to rec_req_ready_o 77 of 2810 ps
}
dict set budget_sections abz_verify {
  # cdone_o: earliest required cdone_o[252] at u_cmd.u_cpl/gain25551
  set_port_budget cdone_o 380 -40
  # cdone_ready_i: latest cdone_ready_i from u_cmd.u_cpl/_29869_
  set_port_budget cdone_ready_i 220 90
  # cdone_valid_o: earliest required cdone_valid_o at u_cmd.u_cpl/_28810_
  set_port_budget cdone_valid_o 280 -20
  # cjob_i: latest cjob_i[358] from u_cmd.u_dispatch/_21762_
  set_port_budget cjob_i 140 40
  # cjob_ready_o: earliest required cjob_ready_o at u_cmd.u_dispatch/_21369_
  set_port_budget cjob_ready_o 70 -10
  # cjob_valid_i: latest cjob_valid_i from u_cmd.u_dispatch/_10752_
  set_port_budget cjob_valid_i 140 50
  # cout_o: earliest required cout_o[9] at u_dma_wr/u_cout/_17992_
  set_port_budget cout_o 1360 10
  # cout_ready_i: latest cout_ready_i from u_dma_wr/u_cout/_23950_
  set_port_budget cout_ready_i 1110 80
  # cout_valid_o: earliest required cout_valid_o at u_dma_wr/u_cout/_17989_
  set_port_budget cout_valid_o 1010 30
  # ddone_o: earliest required ddone_o[252] at u_cmd.u_cpl/gain86004
  set_port_budget ddone_o 400 -40
  # ddone_ready_i: latest ddone_ready_i from u_cmd.u_cpl/_29872_
  set_port_budget ddone_ready_i 220 90
  # ddone_valid_o: earliest required ddone_valid_o at u_cmd.u_cpl/_28811_
  set_port_budget ddone_valid_o 290 -20
  # def_done_i: latest def_done_i[47] from u_deflate/_11111_
  set_port_budget def_done_i 620 70
  # def_done_ready_o: earliest required def_done_ready_o at u_deflate/_16394_
  set_port_budget def_done_ready_o 290 40
  # def_done_valid_i: latest def_done_valid_i from u_deflate/_16392_
  set_port_budget def_done_valid_i 560 80
  # def_job_o: earliest required def_job_o[237] at u_deflate/gain117019
  set_port_budget def_job_o 460 10
  # def_job_ready_i: latest def_job_ready_i from u_deflate/_15756_
  set_port_budget def_job_ready_i 410 60
  # def_job_valid_o: earliest required def_job_valid_o at u_deflate/_15758_
  set_port_budget def_job_valid_o 440 40
  # def_out_i: latest def_out_i[8] from u_deflate/u_enc/u_pack/u_beat_fifo/_9277_
  set_port_budget def_out_i 130 50
  # def_out_ready_o: earliest required def_out_ready_o at u_deflate/u_enc/u_pack/u_beat_fifo/_4237_
  set_port_budget def_out_ready_o 410 50
  # def_out_valid_i: latest def_out_valid_i from gain94994
  set_port_budget def_out_valid_i 390 140
  # djob_i: latest djob_i[348] from u_cmd.u_dispatch/_21911_
  set_port_budget djob_i 140 40
  # djob_ready_o: earliest required djob_ready_o at u_cmd.u_dispatch/_21547_
  set_port_budget djob_ready_o 70 -10
  # djob_valid_i: latest djob_valid_i from u_cmd.u_dispatch/_10728_
  set_port_budget djob_valid_i 130 40
  # dout_o: earliest required dout_o[10] at u_dma_wr/g_dout.u_dout/_17902_
  set_port_budget dout_o 1200 0
  # dout_ready_i: latest dout_ready_i from u_dma_wr/g_dout.u_dout/_23996_
  set_port_budget dout_ready_i 1170 70
  # dout_valid_o: earliest required dout_valid_o at u_dma_wr/g_dout.u_dout/_17985_
  set_port_budget dout_valid_o 840 40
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
  set_port_budget inf_job_ready_i 310 100
  # inf_job_valid_o: earliest required inf_job_valid_o at u_inflate/_11931_
  set_port_budget inf_job_valid_o 650 10
  # inf_out_i: latest inf_out_i[259] from u_inflate/_12888_
  set_port_budget inf_out_i 350 50
  # inf_out_ready_o: earliest required inf_out_ready_o at u_inflate/_11979_
  set_port_budget inf_out_ready_o 150 0
  # inf_out_valid_i: latest inf_out_valid_i from u_inflate/_23701_
  set_port_budget inf_out_valid_i 160 50
  # inf_src_o: earliest required inf_src_o[10] at u_inflate/u_dec/u_src/_6696_
  set_port_budget inf_src_o 460 10
  # inf_src_ready_i: latest inf_src_ready_i from u_inflate/u_dec/u_src/_3581_
  set_port_budget inf_src_ready_i 290 70
  # inf_src_valid_o: earliest required inf_src_valid_o at u_inflate/u_dec/u_src/_3599_
  set_port_budget inf_src_valid_o 420 40
  # rst_ni: latest rst_ni from gain126862
  set_port_budget rst_ni 380 120
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # cjob_i to def_job_o 21 of 2400 ps, cjob_valid_i to def_job_valid_o 22 of 2420 ps, cout_ready_i
  # to def_out_ready_o 23 of 1480 ps, ddone_ready_i to inf_done_ready_o 24 of 2630 ps, def_done_i to
  # cdone_o 409 of 2000 ps, def_done_i to cdone_valid_o 243 of 2100 ps, def_done_i to
  # def_done_ready_o 360 of 2090 ps, def_job_ready_i to cjob_ready_o 23 of 2520 ps, def_out_i to
  # cout_o 21 of 1510 ps, def_out_valid_i to cout_valid_o 27 of 1600 ps, djob_i to inf_job_o 23 of
  # 2060 ps, djob_valid_i to djob_ready_o 136 of 2800 ps, djob_valid_i to inf_job_o 188 of 2070 ps,
  # djob_valid_i to inf_job_valid_o 30 of 2220 ps, dout_ready_i to inf_out_ready_o 27 of 1680 ps,
  # dsrc_i to inf_src_o 55 of 2430 ps, dsrc_valid_i to inf_src_valid_o 84 of 2390 ps, inf_done_i to
  # ddone_o 21 of 2220 ps, inf_done_valid_i to ddone_valid_o 23 of 2560 ps, inf_job_ready_i to
  # djob_ready_o 25 of 2620 ps, inf_out_i to dout_o 21 of 1450 ps, inf_out_valid_i to dout_valid_o
  # 23 of 2000 ps, inf_src_ready_i to dsrc_ready_o 27 of 1770 ps
}
dict set budget_sections abz_integrity {
  # corr_cnt_o: earliest required corr_cnt_o[49] at u_cmd.u_regs/_18642_
  set_port_budget corr_cnt_o 350 30
  # evt_i: latest evt_i[6] from u_deflate/u_tok_buf/_6735_
  set_port_budget evt_i 1240 40
  # inj_arm_i: latest inj_arm_i[6] from u_cmd.u_regs/_19135_
  set_port_budget inj_arm_i 110 40
  # inj_dual_i: latest inj_dual_i from u_cmd.u_regs/_09697_
  set_port_budget inj_dual_i 120 40
  # inj_o: earliest required inj_o[11] at _24_
  set_port_budget inj_o 150 0
  # rst_ni: latest rst_ni from gain126848
  set_port_budget rst_ni 380 120
  # uncorr_cnt_o: earliest required uncorr_cnt_o[56] at u_cmd.u_regs/_15449_
  set_port_budget uncorr_cnt_o 320 30
}
dict set budget_sections abz_crc32 {
  # clear_i: latest clear_i from u_deflate/_15757_
  set_port_budget clear_i 850 50
  # crc32_o: earliest required crc32_o[4] at u_deflate/gain161535
  set_port_budget crc32_o 1540 10
  # data_i: latest data_i[9] from u_deflate/gain142112
  set_port_budget data_i 180 40
  # nbytes_i: latest nbytes_i[3] from u_deflate/gain142119
  set_port_budget nbytes_i 170 40
  # rst_ni: latest rst_ni from u_deflate/gain123453
  set_port_budget rst_ni 380 120
  # seed_i: latest seed_i[29] from u_inflate/_12034_
  set_port_budget seed_i 860 70
  # valid_i: latest valid_i from u_deflate/gain42308
  set_port_budget valid_i 810 40
}
dict set budget_sections abz_adler32 {
  # adler32_o: earliest required adler32_o[16] at u_inflate/_18764_
  set_port_budget adler32_o 360 0
  # clear_i: latest clear_i from u_deflate/_15757_
  set_port_budget clear_i 850 50
  # data_i: latest data_i[9] from u_deflate/gain142112
  set_port_budget data_i 180 40
  # nbytes_i: latest nbytes_i[3] from u_deflate/gain142119
  set_port_budget nbytes_i 170 40
  # rst_ni: latest rst_ni from u_deflate/gain123441
  set_port_budget rst_ni 380 120
  # seed_i: latest seed_i[31] from u_inflate/_12238_
  set_port_budget seed_i 830 70
  # valid_i: latest valid_i from u_deflate/gain42308
  set_port_budget valid_i 810 40
}

# The engine run flattens the context client into the write engine. Its ports other than req_i
# are wired straight to its channel u_chan, so they take the figures of the two channels
# (u_dma_wr/g_cctx.u_cctx.u_chan and u_dma_wr/g_dctx.u_dctx.u_chan), and req_i takes those of
# cctx_req_i and dctx_req_i at the write engine, which drive it without logic between.
dict set budget_sections abz_dma_wr_ctx {
  # aw_drop_o: earliest required aw_drop_o at u_dma_wr/gain98874
  set_port_budget aw_drop_o 1050 30
  # aw_gnt_i: latest aw_gnt_i from u_dma_wr/u_arb/_337_
  set_port_budget aw_gnt_i 1480 100
  # aw_o: earliest required aw_o[1] at u_dma_wr/_15533_
  set_port_budget aw_o 290 20
  # aw_req_o: earliest required aw_req_o at u_dma_wr/_15599_
  set_port_budget aw_req_o 960 60
  # b_err_i: latest b_err_i from u_dma_wr/gain162743
  set_port_budget b_err_i 1090 130
  # b_valid_i: latest b_valid_i from u_dma_wr/_14554_
  set_port_budget b_valid_i 1120 50
  # done_o: earliest required done_o[32] at u_cmd.u_cpl/_29725_
  set_port_budget done_o 350 20
  # done_ready_i: latest done_ready_i from u_cmd.u_cpl/_29871_
  set_port_budget done_ready_i 220 70
  # done_valid_o: earliest required done_valid_o at u_cmd.u_cpl/_29367_
  set_port_budget done_valid_o 320 40
  # idle_o: earliest required idle_o at u_dma_wr/_15596_
  set_port_budget idle_o 340 20
  # in_i: latest in_i[269] from u_inflate/u_copy/u_save/_12179_
  set_port_budget in_i 380 40
  # in_ready_o: earliest required in_ready_o at u_deflate/u_lz_match/u_save/_14238_
  set_port_budget in_ready_o 500 0
  # in_valid_i: latest in_valid_i from u_inflate/u_copy/u_save/_22863_
  set_port_budget in_valid_i 170 40
  # req_i: latest cctx_req_i[9] of the write engine from u_deflate/u_lz_match/u_save/_12985_
  set_port_budget req_i 190 40
  # req_ready_o: earliest required req_ready_o at gain98886
  set_port_budget req_ready_o 320 10
  # req_valid_i: latest req_valid_i from u_inflate/u_copy/u_save/_12074_
  set_port_budget req_valid_i 200 40
  # rst_ni: latest rst_ni from u_dma_wr/gain126130
  set_port_budget rst_ni 380 120
  # w_o: earliest required w_o[38] at u_dma_wr/_11477_
  set_port_budget w_o 270 20
  # w_ready_i: latest w_ready_i from u_dma_wr/_14547_
  set_port_budget w_ready_i 550 80
  # w_valid_o: earliest required w_valid_o at u_dma_wr/_08237_
  set_port_budget w_valid_o 520 60
  # Combinational paths, each with its delay in synthesis and the time its budgets leave:
  # in_i to in_ready_o 774 of 2120 ps, req_valid_i to req_ready_o 77 of 2480 ps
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
