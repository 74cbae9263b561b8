# The extra loop pass reads past the rerun masks and writes a lane window
# that does not exist, which elaboration drops. Only registers and ports are
# matched. The overflow map words share one large input cone, so they are
# proved as one partition, and a cone that the SAT strategy cannot finish
# quickly goes to pdr, whose structural hashing merges the identical logic.
[gold]
read_slang gold_rtl/cnm_pkg.sv gold_rtl/cnm_ra_pkg.sv gold_rtl/cnm_sched.sv --top cnm_sched -D SYNTHESIS --ignore-assertions -Wno-range-oob
prep -top cnm_sched

[gate]
read_slang rtl/cnm_pkg.sv rtl/cnm_ra_pkg.sv rtl/cnm_sched.sv --top cnm_sched -D SYNTHESIS --ignore-assertions -Wno-range-oob
prep -top cnm_sched

[match *]
nodefault
gold-match *_q
gold-match o_*
gold-match i_*

[collect *]
group ovf_map_q*
group lane_window_q*
group o_*

[strategy sat]
use sat
depth 1
timeout 5

[strategy pdr]
use sby
engine abc pdr
pin cnm_sched.ovf_map_q
