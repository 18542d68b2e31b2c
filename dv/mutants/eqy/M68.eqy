# Equivalence of mutant M68
# The mutant runs the lane loop that merges the inserts one index past the last lane. slang
# rejects the out-of-range index, which Verilator builds with a warning, so the check is turned
# off on both sides. The table is read with 2 banks of 4 rows, because the row-valid flags of the
# full size do not finish in the runner's time limit, and the loop bounds follow the same
# parameters at every size. The out-of-range lane reads an element that does not exist. Undefined
# bits are set to 0 on both sides, as the simulation reads them, because otherwise the solver may
# choose them freely.

# Read the unchanged RTL and the mutant, with the submodules of abz_lz_table as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -Wno-index-oob -I gold/rtl/include -f gold.f --top abz_lz_table -G TableRows=4 -G TableBanks=2
hierarchy -top abz_lz_table
blackbox abz_lz_table %n
prep -top abz_lz_table
setundef -zero

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -Wno-index-oob -I rtl/include -f rtl/abz_top.f --top abz_lz_table -G TableRows=4 -G TableBanks=2
hierarchy -top abz_lz_table
blackbox abz_lz_table %n
prep -top abz_lz_table
setundef -zero

# Prove each partition by induction
[strategy sat]
use sat
depth 5
