# Equivalence of mutant M45

# Read the unchanged RTL and the mutant, with the submodules of abz_dma_rd as black boxes
[gold]
read_slang --best-effort-hierarchy -D SYNTHESIS -I gold/rtl/include -f gold.f --top abz_dma_rd
hierarchy -top abz_dma_rd
blackbox abz_dma_rd %n
prep -top abz_dma_rd

[gate]
read_slang --best-effort-hierarchy -D SYNTHESIS -I rtl/include -f rtl/abz_top.f --top abz_dma_rd
hierarchy -top abz_dma_rd
blackbox abz_dma_rd %n
prep -top abz_dma_rd

# Prove each partition by induction
[strategy sat]
use sat
depth 5
