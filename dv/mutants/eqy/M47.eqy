# Equivalence of mutant M47

# Read the unchanged RTL and the mutant, with the submodules of abz_inf_copy as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -I gold/rtl/include -f gold.f --top abz_inf_copy
hierarchy -top abz_inf_copy
blackbox abz_inf_copy %n
prep -top abz_inf_copy

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -I rtl/include -f rtl/abz_top.f --top abz_inf_copy
hierarchy -top abz_inf_copy
blackbox abz_inf_copy %n
prep -top abz_inf_copy

# Prove each partition by induction
[strategy sat]
use sat
depth 5
