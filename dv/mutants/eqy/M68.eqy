# Equivalence of mutant M68
# The mutant runs the lane loop that merges the inserts one index past the last lane. slang rejects the out-of-range index, which Verilator builds with a
# warning, so the check is turned off on both sides.

# Read the unchanged RTL and the mutant, with the submodules of abz_lz_table as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -Wno-index-oob -I gold/rtl/include -f gold.f --top abz_lz_table
hierarchy -top abz_lz_table
blackbox abz_lz_table %n
prep -top abz_lz_table

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -Wno-index-oob -I rtl/include -f rtl/abz_top.f --top abz_lz_table
hierarchy -top abz_lz_table
blackbox abz_lz_table %n
prep -top abz_lz_table

# Prove each partition by induction
[strategy sat]
use sat
depth 5
