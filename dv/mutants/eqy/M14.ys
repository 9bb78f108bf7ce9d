# GOLD
# Unpacked arrays stay flops with their own names, so that equiv_make pairs the reduced blocks.
# The outer clip multiplexers of lines 244 and 247 become the only $_MUX_ gates of the design.
# The original has one clip for both lines, because opt_merge shares them.
read_slang --no-implicit-memories @TREE@/rtl/bly_pkg.sv @TREE@/rtl/ctrl/bly_ctrl_pkg.sv @TREE@/rtl/mem/bly_mem_pkg.sv @TREE@/rtl/xform/bly_xform_pkg.sv @ORIGINAL@ --top bly_mip
prep -top bly_mip
async2sync
select -assert-none t:$_MUX_
select -assert-count 16 t:$mux a:src=*:24[47].37-* %i
techmap t:$mux a:src=*:24[47].37-* %i
rename bly_mip gold
design -stash gold

# GATE
read_slang --no-implicit-memories @TREE@/rtl/bly_pkg.sv @TREE@/rtl/ctrl/bly_ctrl_pkg.sv @TREE@/rtl/mem/bly_mem_pkg.sv @TREE@/rtl/xform/bly_xform_pkg.sv @MUTATED@ --top bly_mip
prep -top bly_mip
async2sync
select -assert-none t:$_MUX_
select -assert-count 32 t:$mux a:src=*:24[47].37-* %i
techmap t:$mux a:src=*:24[47].37-* %i
rename bly_mip gate
design -stash gate

# MERGE
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
# A backward merge of the clip gates would pair the < and <= compares, which differ at zero, so
# they merge forward only and their outputs are left as $equiv cells for equiv_simple.
equiv_struct -icells -fwonly $_MUX_

# Merged cells leave their two outputs joined by a connection. opt_clean folds them, so that
# equiv_simple skips the $equiv cells whose sides are now one signal. The keep attribute stops
# opt_clean from removing an $equiv cell whose output is unused.
setattr -set keep 1 t:$equiv
opt_clean
equiv_status

# PROOF
# Each cone ends at the merged flops, which are free inputs. With -seq 1 a cell that fails is
# retried through the multipliers of the cycle before, and one such retry ran for minutes.
equiv_simple -seq 0
equiv_status -assert
