[gold]
read_slang @TREE@/rtl/bly_pkg.sv @TREE@/rtl/ctrl/bly_ctrl_pkg.sv @TREE@/rtl/mem/bly_mem_pkg.sv @TREE@/rtl/xform/bly_xform_pkg.sv @TREE@/rtl/ec/bly_ec_tables_pkg.sv @TREE@/rtl/ec/bly_ec_pkg.sv @TREE@/rtl/ec/bly_ec_bin_pkg.sv @TREE@/rtl/search/bly_search_pkg.sv @TREE@/rtl/decide/bly_decide_pkg.sv @TREE@/rtl/recon/bly_recon_pkg.sv @ORIGINAL@ --top bly_decide_rate
prep -top bly_decide_rate

[gate]
read_slang @TREE@/rtl/bly_pkg.sv @TREE@/rtl/ctrl/bly_ctrl_pkg.sv @TREE@/rtl/mem/bly_mem_pkg.sv @TREE@/rtl/xform/bly_xform_pkg.sv @TREE@/rtl/ec/bly_ec_tables_pkg.sv @TREE@/rtl/ec/bly_ec_pkg.sv @TREE@/rtl/ec/bly_ec_bin_pkg.sv @TREE@/rtl/search/bly_search_pkg.sv @TREE@/rtl/decide/bly_decide_pkg.sv @TREE@/rtl/recon/bly_recon_pkg.sv @MUTATED@ --top bly_decide_rate
prep -top bly_decide_rate

[collect *]
group *

[strategy simple]
use sat
depth 2
