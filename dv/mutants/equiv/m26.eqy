# Result file shape (180 x 32). The extra tile's part-selects lie wholly
# outside the padded words, which slang refuses by default, so the check is
# turned off. The stacked recorder RAM is not covered here because the
# mutant does not build there (its read data gets a second driver).
[gold]
read_slang gold_rtl/cnm_ram_sp.sv syn/cnm_macros.sv --top cnm_ram_sp -G DEPTH=180 -G WIDTH=32 -D SYNTHESIS --ignore-assertions -Wno-range-oob
prep -top cnm_ram_sp

[gate]
read_slang rtl/cnm_ram_sp.sv syn/cnm_macros.sv --top cnm_ram_sp -G DEPTH=180 -G WIDTH=32 -D SYNTHESIS --ignore-assertions -Wno-range-oob
prep -top cnm_ram_sp

[strategy sat]
use sat
depth 2
