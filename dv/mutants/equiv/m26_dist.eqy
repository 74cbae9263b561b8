# The extra tile's part-selects are out of range, which is an error by default
[gold]
read_slang gold_rtl/cnm_pkg.sv gold_rtl/cnm_ra_pkg.sv gold_rtl/cnm_sync.sv gold_rtl/cnm_ram_sp.sv gold_rtl/cnm_result_file.sv gold_rtl/cnm_repair_dist.sv  syn/cnm_macros.sv --top cnm_repair_dist -D SYNTHESIS --ignore-assertions -Wno-range-oob
prep -top cnm_repair_dist

[gate]
read_slang rtl/cnm_pkg.sv rtl/cnm_ra_pkg.sv rtl/cnm_sync.sv rtl/cnm_ram_sp.sv rtl/cnm_result_file.sv rtl/cnm_repair_dist.sv  syn/cnm_macros.sv --top cnm_repair_dist -D SYNTHESIS --ignore-assertions -Wno-range-oob
prep -top cnm_repair_dist

[strategy sat]
use sat
depth 5
