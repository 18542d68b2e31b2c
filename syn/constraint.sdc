# Timing constraints for ASAP7 (ps)

set clk_period 3000

# Port budgets: a third of the cycle for logic outside the block on each side
set in_delay_max 1000
set in_delay_min 100
set out_delay_max 1000
set out_delay_min 50

# Clock
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Inputs and outputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $in_delay_max $data_inputs
set_input_delay -clock clk_i -min $in_delay_min $data_inputs
set_output_delay -clock clk_i -max $out_delay_max [all_outputs]
set_output_delay -clock clk_i -min $out_delay_min [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Sub-block budgets
# A block laid out apart from its unit takes the budget of each port group from the buffered
# netlist of the engine run at b672a3b (make synth-budgets). An input delay is the latest arrival
# at WC and the earliest at BC where the group is driven outside the block. An output delay
# leaves the earliest setup required time at WC and the latest hold required time of either
# corner. Each is rounded to 10 ps against the block. A port not named keeps the default budget.
proc set_port_budget {name max min} {
  set ports [get_ports $name]
  if {[get_property [lindex $ports 0] direction] eq "input"} {
    set_input_delay -clock clk_i -max $max $ports
    set_input_delay -clock clk_i -min $min $ports
  } else {
    set_output_delay -clock clk_i -max $max $ports
    set_output_delay -clock clk_i -min $min $ports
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
