[options]
mode bmc
depth 19

[engines]
abc bmc3

[script]
read_slang -G SLOTS=1 bly_pkg.sv bly_ctrl_pkg.sv bly_reset_sync.sv bly_slot_sched.sv bly_slot_sched_formal.sv
prep -top bly_slot_sched_formal

[files]
../../rtl/bly_pkg.sv
../../rtl/ctrl/bly_ctrl_pkg.sv
../../rtl/ctrl/bly_reset_sync.sv
../../rtl/sched/bly_slot_sched.sv
bly_slot_sched_formal.sv
