[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang bly_reset_sync.sv bly_reset_sync_formal.sv
prep -top bly_reset_sync_formal

[files]
../../rtl/ctrl/bly_reset_sync.sv
bly_reset_sync_formal.sv
