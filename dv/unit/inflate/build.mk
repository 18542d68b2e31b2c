# Inflate testbench build rules

# Compile the stimulus file like a slow file
Vtb_inflate_tb_inflate__0.o: Vtb_inflate__pch.h.slow.gch
Vtb_inflate_tb_inflate__0.o: OPT_FAST = $(OPT_SLOW)
Vtb_inflate_tb_inflate__0.o: VK_PCH_I_FAST = $(VK_PCH_I_SLOW)
