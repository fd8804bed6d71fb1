# =============================================================================
# fifo.sby : flop FIFO, order, count and flags
# =============================================================================

[tasks]
prove_d1 prove d1
prove_d3 prove d3
prove_d4 prove d4
cover_d3 cover d3

[options]
timeout 120
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
d1: read_slang -D FORMAL -G DEPTH=1 --top vtnr_fifo_props vtnr_fifo.sv vtnr_fifo_props.sv
d3: read_slang -D FORMAL -G DEPTH=3 --top vtnr_fifo_props vtnr_fifo.sv vtnr_fifo_props.sv
d4: read_slang -D FORMAL -G DEPTH=4 --top vtnr_fifo_props vtnr_fifo.sv vtnr_fifo_props.sv
prep -top vtnr_fifo_props

[files]
../../rtl/vtnr_fifo.sv
vtnr_fifo_props.sv
