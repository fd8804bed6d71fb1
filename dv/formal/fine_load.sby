# =============================================================================
# fine_load.sby : centre, window reads and hand-over of the fine loader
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
read_slang --no-proc -D FORMAL --top vtnr_fine_load_props vtnr_pkg.sv vtnr_fine_pkg.sv vtnr_fine_load.sv vtnr_fine_load_props.sv
# processes are lowered here without folding, so that the unused window
# logic is dropped before prep, which is slow on the full loader
proc -noopt
opt_clean
prep -top vtnr_fine_load_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_fine_pkg.sv
../../rtl/vtnr_fine_load.sv
vtnr_fine_load_props.sv
