[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang bly_pkg.sv bly_ctrl_pkg.sv bly_reset_sync.sv bly_cfg_check.sv bly_reg_file.sv bly_reg_file_formal.sv
prep -top bly_reg_file_formal

[files]
../../rtl/bly_pkg.sv
../../rtl/ctrl/bly_ctrl_pkg.sv
../../rtl/ctrl/bly_reset_sync.sv
../../rtl/ctrl/bly_cfg_check.sv
../../rtl/ctrl/bly_reg_file.sv
bly_reg_file_formal.sv
