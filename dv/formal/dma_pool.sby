# =============================================================================
# dma_pool.sby : outstanding burst pool, counts and allows
# =============================================================================

[tasks]
prove_small prove small
prove_write prove write
prove_read  prove read
cover_small cover small

[options]
timeout 120
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
small: read_slang -D FORMAL --top vtnr_dma_pool_props vtnr_dma_pool.sv vtnr_dma_pool_props.sv
write: read_slang -D FORMAL -D POOL_WRITE --top vtnr_dma_pool_props vtnr_dma_pool.sv vtnr_dma_pool_props.sv
read:  read_slang -D FORMAL -D POOL_READ --top vtnr_dma_pool_props vtnr_dma_pool.sv vtnr_dma_pool_props.sv
prep -top vtnr_dma_pool_props

[files]
../../rtl/vtnr_dma_pool.sv
vtnr_dma_pool_props.sv
