# Equivalence of mutant M33

# Read the unchanged RTL and the mutant, with the submodules of abz_cksum as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -I gold/rtl/include -f gold.f --top abz_cksum
hierarchy -top abz_cksum
blackbox abz_cksum %n
prep -top abz_cksum

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -I rtl/include -f rtl/abz_top.f --top abz_cksum
hierarchy -top abz_cksum
blackbox abz_cksum %n
prep -top abz_cksum

# Prove each partition with abc, because Yosys sat does not finish on the CRC partitions
[strategy pdr]
use sby
depth 5
engine abc pdr
