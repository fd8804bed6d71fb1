# =============================================================================
# fifo_ram.sby : RAM FIFO, order, count and flags
# =============================================================================

[tasks]
prove_d2 prove d2
prove_d3 prove d3
prove_d4 prove d4
prove_d16 prove d16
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
d2: read_slang -D FORMAL -G DEPTH=2 --top vtnr_fifo_ram_props vtnr_ram_1r1w_model.sv vtnr_ram_1r1w.sv vtnr_fifo_ram.sv vtnr_fifo_ram_props.sv
d3: read_slang -D FORMAL -G DEPTH=3 --top vtnr_fifo_ram_props vtnr_ram_1r1w_model.sv vtnr_ram_1r1w.sv vtnr_fifo_ram.sv vtnr_fifo_ram_props.sv
d4: read_slang -D FORMAL -G DEPTH=4 --top vtnr_fifo_ram_props vtnr_ram_1r1w_model.sv vtnr_ram_1r1w.sv vtnr_fifo_ram.sv vtnr_fifo_ram_props.sv
d16: read_slang -D FORMAL -G DEPTH=16 --top vtnr_fifo_ram_props vtnr_ram_1r1w_model.sv vtnr_ram_1r1w.sv vtnr_fifo_ram.sv vtnr_fifo_ram_props.sv
prep -top vtnr_fifo_ram_props

[files]
../../rtl/vtnr_ram_1r1w_model.sv
../../rtl/vtnr_ram_1r1w.sv
../../rtl/vtnr_fifo_ram.sv
vtnr_fifo_ram_props.sv
