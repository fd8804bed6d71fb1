# =============================================================================
# seq.sby : slot allocation and held references of the sequencer
# =============================================================================

[tasks]
prove
cover

[options]
timeout 300
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top vtnr_seq_props vtnr_pkg.sv vtnr_fifo.sv vtnr_seq_check.sv vtnr_seq_slots.sv vtnr_seq_sched.sv vtnr_seq.sv vtnr_seq_props.sv
prep -top vtnr_seq_props
# free commit checks and format or base changes, so every configuration is covered
cutpoint w:u_seq.check_done w:u_seq.check_pass w:u_seq.check_cfg w:u_seq.check_geom
cutpoint w:u_seq.format_change w:u_seq.base_change
opt_clean

[files]
../../rtl/vtnr_pkg.sv
../../rtl/vtnr_fifo.sv
../../rtl/vtnr_seq_check.sv
../../rtl/vtnr_seq_slots.sv
../../rtl/vtnr_seq_sched.sv
../../rtl/vtnr_seq.sv
vtnr_seq_props.sv
