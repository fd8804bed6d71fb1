# =============================================================================
# composer_front.sby : predictor range of the composer front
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
read_slang -D FORMAL --top vtnr_composer_front_props vtnr_pkg.sv vtnr_composer_front.sv vtnr_composer_front_props.sv
prep -top vtnr_composer_front_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_composer_front.sv
vtnr_composer_front_props.sv
