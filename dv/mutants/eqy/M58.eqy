# Equivalence of mutant M58

# Read the unchanged RTL and the mutant, with the submodules of abz_dma_wr as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -I gold/rtl/include -f gold.f --top abz_dma_wr
hierarchy -top abz_dma_wr
blackbox abz_dma_wr %n
prep -top abz_dma_wr

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -I rtl/include -f rtl/abz_top.f --top abz_dma_wr
hierarchy -top abz_dma_wr
blackbox abz_dma_wr %n
prep -top abz_dma_wr

# Prove each partition by induction
[strategy sat]
use sat
depth 5
