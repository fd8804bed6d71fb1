# =============================================================================
# median.sby : median value of the median unit
# =============================================================================

[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top vtnr_median_props vtnr_pkg.sv vtnr_median.sv vtnr_median_props.sv
prep -top vtnr_median_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_median.sv
vtnr_median_props.sv
