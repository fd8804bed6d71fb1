# =============================================================================
# seq_slots.sby : slot ownership of the slot ring
# =============================================================================

[tasks]
prove
cover

[options]
timeout 120
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top vtnr_seq_slots_props vtnr_pkg.sv vtnr_seq_slots.sv vtnr_seq_slots_props.sv
prep -top vtnr_seq_slots_props

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_seq_slots.sv
vtnr_seq_slots_props.sv
