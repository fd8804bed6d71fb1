# =============================================================================
# composer_refine.sby : candidate and winner range of the composer refinement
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
read_slang --no-proc -D FORMAL --top vtnr_composer_refine_props vtnr_pkg.sv vtnr_sad_array.sv vtnr_composer_refine.sv vtnr_composer_refine_props.sv
# free costs, so the proof holds for every window and block, cut before prep
# so that the buffers behind the costs are removed before its checks
proc -noopt
cutpoint w:u_refine.u_sad_array.acc_r
opt_clean
prep -top vtnr_composer_refine_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_sad_array.sv
../../rtl/vtnr_composer_refine.sv
vtnr_composer_refine_props.sv
