# =============================================================================
# dma_split.sby : burst splitter, sizes, pages and order
# =============================================================================

[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top vtnr_dma_split_props vtnr_pkg.sv vtnr_dma_pkg.sv vtnr_dma_split.sv vtnr_dma_split_props.sv
prep -top vtnr_dma_split_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_dma_pkg.sv
../../rtl/vtnr_dma_split.sv
vtnr_dma_split_props.sv
