# =============================================================================
# spatial.sby : line store order and completion bound of the spatial filter
# =============================================================================

[tasks]
bmc
cover

[options]
timeout 600
bmc: mode bmc
bmc: depth 34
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
