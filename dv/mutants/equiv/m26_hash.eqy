# Online word-hash shape (512 x 8, a single narrow macro)
[gold]
read_slang gold_rtl/cnm_ram_sp.sv syn/cnm_macros.sv --top cnm_ram_sp -G DEPTH=512 -G WIDTH=8 -D SYNTHESIS --ignore-assertions -Wno-range-oob
prep -top cnm_ram_sp

[gate]
read_slang rtl/cnm_ram_sp.sv syn/cnm_macros.sv --top cnm_ram_sp -G DEPTH=512 -G WIDTH=8 -D SYNTHESIS --ignore-assertions -Wno-range-oob
prep -top cnm_ram_sp

[strategy sat]
use sat
depth 2
