# Hold repair beside RAM macros

# Let timing repair add buffers up to half the instance count. The fakeram and fakeregfile
# Liberty asks 50 ps of hold at the write pins in both corners, so each write pin driven
# straight from a flop needs a chain of hold buffers, and ten macros exceed the stock limit
# of 20%.
rename repair_timing_helper repair_timing_helper_stock
proc repair_timing_helper {args} {
  repair_timing_helper_stock -max_buffer_percent 50 {*}$args
}
