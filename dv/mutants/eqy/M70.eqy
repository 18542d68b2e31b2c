# Equivalence of mutant M70
# The mutant runs the bank loop of one lane's insert one index past the last bank. slang rejects
# the out-of-range index, which Verilator builds with a warning, so the check is turned off on
# both sides. The table is read with 2 banks of 4 rows, because the row-valid flags of the full
# size do not finish in the runner's time limit, and the loop bounds follow the same parameters at
# every size.

# Read the unchanged RTL and the mutant, with the submodules of abz_lz_table as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -Wno-index-oob -I gold/rtl/include -f gold.f --top abz_lz_table -G TableRows=4 -G TableBanks=2
hierarchy -top abz_lz_table
blackbox abz_lz_table %n
prep -top abz_lz_table

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -Wno-index-oob -I rtl/include -f rtl/abz_top.f --top abz_lz_table -G TableRows=4 -G TableBanks=2
hierarchy -top abz_lz_table
blackbox abz_lz_table %n
prep -top abz_lz_table

# Prove each partition by induction
[strategy sat]
use sat
depth 5
