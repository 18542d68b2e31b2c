# Equivalence of mutant M24

# Read the unchanged RTL and the mutant, with the submodules of abz_inf_dec as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -I gold/rtl/include -f gold.f --top abz_inf_dec
hierarchy -top abz_inf_dec
blackbox abz_inf_dec %n
prep -top abz_inf_dec

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -I rtl/include -f rtl/abz_top.f --top abz_inf_dec
hierarchy -top abz_inf_dec
blackbox abz_inf_dec %n
prep -top abz_inf_dec

# Prove each partition by induction
[strategy sat]
use sat
depth 5
