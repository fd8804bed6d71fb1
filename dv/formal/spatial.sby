# =============================================================================
# spatial.sby : line store order and completion bound of the spatial filter
# =============================================================================

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 34

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top vtnr_spatial_ctrl_props vtnr_pkg.sv vtnr_spatial_pkg.sv vtnr_spatial_ctrl.sv vtnr_spatial_ctrl_props.sv
prep -top vtnr_spatial_ctrl_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_spatial_pkg.sv
../../rtl/vtnr_spatial_ctrl.sv
vtnr_spatial_ctrl_props.sv
