+incdir+dv/unit/seq
rtl/vtnr_pkg.sv
rtl/vtnr_fifo.sv
rtl/vtnr_fifo_ram.sv
rtl/vtnr_ram_1r1w_model.sv
rtl/vtnr_ram_1r1w.sv
rtl/vtnr_ram_sp_model.sv
rtl/vtnr_ram_sp.sv
rtl/vtnr_seq_check.sv
rtl/vtnr_seq_slots.sv
rtl/vtnr_seq_sched.sv
rtl/vtnr_seq.sv
dv/unit/seq/tb_seq.sv
