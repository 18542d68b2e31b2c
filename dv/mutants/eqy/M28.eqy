# Equivalence of mutant M28
# slang rejects the ninth lane of the mutant as an out-of-range index, which Verilator
# builds with a warning, so the check is turned off on both sides.

# Read the unchanged RTL and the mutant, with the submodules of abz_lz_window as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -Wno-index-oob -I gold/rtl/include -f gold.f --top abz_lz_window
hierarchy -top abz_lz_window
blackbox abz_lz_window %n
prep -top abz_lz_window

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -Wno-index-oob -I rtl/include -f rtl/abz_top.f --top abz_lz_window
hierarchy -top abz_lz_window
blackbox abz_lz_window %n
prep -top abz_lz_window

# Prove each partition by induction
[strategy sat]
use sat
depth 5
