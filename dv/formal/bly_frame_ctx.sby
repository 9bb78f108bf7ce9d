[options]
mode prove

[engines]
abc pdr

[script]
read_slang bly_pkg.sv bly_ctrl_pkg.sv bly_formal_pkg.sv bly_reset_sync.sv bly_frame_ctx.sv bly_input_sof.sv bly_seq_slot.sv bly_seq.sv bly_frame_ctx_formal.sv
prep -top bly_frame_ctx_formal

[files]
../../rtl/bly_pkg.sv
../../rtl/ctrl/bly_ctrl_pkg.sv
bly_formal_pkg.sv
../../rtl/ctrl/bly_reset_sync.sv
../../rtl/ctrl/bly_frame_ctx.sv
../../rtl/input/bly_input_sof.sv
../../rtl/sched/bly_seq_slot.sv
../../rtl/sched/bly_seq.sv
bly_frame_ctx_formal.sv
