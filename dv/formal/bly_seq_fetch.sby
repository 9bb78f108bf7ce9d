[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -G FETCH_SPACING=1 bly_pkg.sv bly_ctrl_pkg.sv bly_reset_sync.sv bly_seq_slot.sv bly_seq.sv bly_seq_formal.sv
prep -top bly_seq_formal

[files]
../../rtl/bly_pkg.sv
../../rtl/ctrl/bly_ctrl_pkg.sv
../../rtl/ctrl/bly_reset_sync.sv
../../rtl/sched/bly_seq_slot.sv
../../rtl/sched/bly_seq.sv
bly_seq_formal.sv
