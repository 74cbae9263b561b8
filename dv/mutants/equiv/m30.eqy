# Only the ARR_DAT branch holds the mutated line, so the other types are unchanged
[gold]
read_slang gold_rtl/cnm_pkg.sv gold_rtl/cnm_ra_pkg.sv gold_rtl/cnm_sync.sv gold_rtl/cnm_ram_sp.sv gold_rtl/cnm_ram_repairable.sv gold_rtl/cnm_clock_gate.sv gold_rtl/cnm_collar.sv  syn/cnm_macros.sv --top cnm_ram_repairable -G TYPE=ARR_DAT -D SYNTHESIS --ignore-assertions
prep -top cnm_ram_repairable

[gate]
read_slang rtl/cnm_pkg.sv rtl/cnm_ra_pkg.sv rtl/cnm_sync.sv rtl/cnm_ram_sp.sv rtl/cnm_ram_repairable.sv rtl/cnm_clock_gate.sv rtl/cnm_collar.sv  syn/cnm_macros.sv --top cnm_ram_repairable -G TYPE=ARR_DAT -D SYNTHESIS --ignore-assertions
prep -top cnm_ram_repairable

[strategy sat]
use sat
depth 5
