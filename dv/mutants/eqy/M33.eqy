# Equivalence of mutant M33

# Read the unchanged RTL and the mutant, with the submodules of abz_adler32 as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -I gold/rtl/include -f gold.f --top abz_adler32
hierarchy -top abz_adler32
blackbox abz_adler32 %n
prep -top abz_adler32

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -I rtl/include -f rtl/abz_top.f --top abz_adler32
hierarchy -top abz_adler32
blackbox abz_adler32 %n
prep -top abz_adler32

# Prove each partition with abc pdr
[strategy pdr]
use sby
depth 5
engine abc pdr
