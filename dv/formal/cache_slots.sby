# =============================================================================
# cache_slots.sby : pin counts and pinned tags of the tile slots
# =============================================================================

# The slot, window and index arrays are mapped to flops before the proof,
# because the induction step did not finish with them as solver arrays.
[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G TILES=8 -G HANDLES=4 --top vtnr_cache_slots_props vtnr_pkg.sv vtnr_cache_pkg.sv vtnr_cache_slots.sv vtnr_cache_slots_props.sv
prep -top vtnr_cache_slots_props
memory_map
opt -fast

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_cache_pkg.sv
../../rtl/vtnr_cache_slots.sv
vtnr_cache_slots_props.sv
