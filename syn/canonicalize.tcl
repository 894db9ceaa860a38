# Map read-only memories to logic here. The FFT twiddle tables are case
# statements of 4096 x 16 bits that the frontend turns into ROMs, and those
# would trip the flow's memory size limit, which is meant for RAMs. The fine
# stage of synthesis would map them to the same logic later.
yosys memory_collect
yosys memory_map t:\$mem_v2 r:WR_PORTS=0 %i
