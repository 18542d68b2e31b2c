# Equivalence of mutant M40

# Read the unchanged RTL and the mutant, with the submodules of abz_integrity as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -I gold/rtl/include -f gold.f --top abz_integrity
hierarchy -top abz_integrity
blackbox abz_integrity %n
prep -top abz_integrity

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -I rtl/include -f rtl/abz_top.f --top abz_integrity
hierarchy -top abz_integrity
blackbox abz_integrity %n
prep -top abz_integrity

# Prove each partition by induction
[strategy sat]
use sat
depth 5
