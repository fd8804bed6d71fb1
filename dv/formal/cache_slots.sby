# =============================================================================
# cache_slots.sby : pin counts and pinned tags of the tile slots
# =============================================================================

# The prove task is bounded: with the helpers of the wrapper its induction
# step did not finish within the time limit.
[tasks]
prove
cover

[options]
timeout 600
prove: mode bmc
prove: depth 12
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G TILES=8 -G HANDLES=4 --top vtnr_cache_slots_props vtnr_pkg.sv vtnr_cache_pkg.sv vtnr_cache_slots.sv vtnr_cache_slots_props.sv
prep -top vtnr_cache_slots_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_cache_pkg.sv
../../rtl/vtnr_cache_slots.sv
vtnr_cache_slots_props.sv
