# =============================================================================
# fine_load.sby : centre clamp and first mask of the fine loader
# =============================================================================

[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top vtnr_fine_load_props vtnr_pkg.sv vtnr_fine_pkg.sv vtnr_fine_load.sv vtnr_fine_load_props.sv
prep -top vtnr_fine_load_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_fine_pkg.sv
../../rtl/vtnr_fine_load.sv
vtnr_fine_load_props.sv
