[gold]
read_slang gold_rtl/cnm_pkg.sv gold_rtl/cnm_sync.sv gold_rtl/cnm_misr.sv gold_rtl/cnm_fuse_ctrl.sv --top cnm_fuse_ctrl -D SYNTHESIS
prep -top cnm_fuse_ctrl

[gate]
read_slang rtl/cnm_pkg.sv rtl/cnm_sync.sv rtl/cnm_misr.sv rtl/cnm_fuse_ctrl.sv --top cnm_fuse_ctrl -D SYNTHESIS
prep -top cnm_fuse_ctrl

[strategy sat]
use sat
depth 5
