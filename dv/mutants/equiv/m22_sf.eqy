# The mutated loop sits in assertion code. The frontend defines SYNTHESIS by
# default, so it is undefined here to elaborate that code, and rows_unique is
# kept so that it is matched and compared.
[gold]
read_slang gold_rtl/cnm_pkg.sv gold_rtl/cnm_ra_pkg.sv gold_rtl/cnm_sync.sv gold_rtl/cnm_ram_sp.sv gold_rtl/cnm_ram_repairable.sv gold_rtl/cnm_clock_gate.sv gold_rtl/cnm_collar.sv  syn/cnm_macros.sv --top cnm_collar -G TYPE=ARR_SF -U SYNTHESIS --ignore-assertions
setattr -set keep 1 w:rows_unique
prep -top cnm_collar

[gate]
read_slang rtl/cnm_pkg.sv rtl/cnm_ra_pkg.sv rtl/cnm_sync.sv rtl/cnm_ram_sp.sv rtl/cnm_ram_repairable.sv rtl/cnm_clock_gate.sv rtl/cnm_collar.sv  syn/cnm_macros.sv --top cnm_collar -G TYPE=ARR_SF -U SYNTHESIS --ignore-assertions
setattr -set keep 1 w:rows_unique
prep -top cnm_collar

[strategy sat]
use sat
depth 5
