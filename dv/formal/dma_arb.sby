# =============================================================================
# dma_arb.sby : round-robin arbiter, grants and waiting bound
# =============================================================================

[tasks]
prove_n3 prove n3
prove_n4 prove n4
prove_n6 prove n6
cover_n6 cover n6

[options]
timeout 120
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n3: read_slang -D FORMAL -G N=3 --top vtnr_dma_arb_props vtnr_dma_arb.sv vtnr_dma_arb_props.sv
n4: read_slang -D FORMAL -G N=4 --top vtnr_dma_arb_props vtnr_dma_arb.sv vtnr_dma_arb_props.sv
n6: read_slang -D FORMAL -G N=6 --top vtnr_dma_arb_props vtnr_dma_arb.sv vtnr_dma_arb_props.sv
prep -top vtnr_dma_arb_props

[files]
../../rtl/vtnr_dma_arb.sv
vtnr_dma_arb_props.sv
