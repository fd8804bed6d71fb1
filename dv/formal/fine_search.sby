# =============================================================================
# fine_search.sby : candidates, window offsets and winner of the fine search
# =============================================================================

[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --no-proc -D FORMAL --top vtnr_fine_search_props vtnr_pkg.sv vtnr_fine_pkg.sv vtnr_sad_array.sv vtnr_fine_search.sv vtnr_fine_search_props.sv
# free costs and winner choices, so the proof holds for every window and block,
# cut before prep so that the buffers behind the costs are removed first
proc -noopt
cutpoint w:u_search.u_array.acc_r w:u_search.better
opt_clean
prep -top vtnr_fine_search_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_fine_pkg.sv
../../rtl/vtnr_sad_array.sv
../../rtl/vtnr_fine_search.sv
vtnr_fine_search_props.sv
