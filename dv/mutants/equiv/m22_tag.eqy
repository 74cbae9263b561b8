# The mutated loop sits in assertion code, so SYNTHESIS is left undefined to
# elaborate it. rows_unique is kept, so it is matched and compared.
[gold]
read_slang gold_rtl/cnm_pkg.sv gold_rtl/cnm_ra_pkg.sv gold_rtl/cnm_sync.sv gold_rtl/cnm_ram_sp.sv gold_rtl/cnm_ram_repairable.sv gold_rtl/cnm_clock_gate.sv gold_rtl/cnm_collar.sv  syn/cnm_macros.sv --top cnm_collar -G TYPE=ARR_TAG -U SYNTHESIS --ignore-assertions
setattr -set keep 1 w:rows_unique
prep -top cnm_collar

[gate]
read_slang rtl/cnm_pkg.sv rtl/cnm_ra_pkg.sv rtl/cnm_sync.sv rtl/cnm_ram_sp.sv rtl/cnm_ram_repairable.sv rtl/cnm_clock_gate.sv rtl/cnm_collar.sv  syn/cnm_macros.sv --top cnm_collar -G TYPE=ARR_TAG -U SYNTHESIS --ignore-assertions
setattr -set keep 1 w:rows_unique
prep -top cnm_collar

[strategy sat]
use sat
depth 5

# All nets in one partition, which saves a solver process per net
[collect *]
group *
