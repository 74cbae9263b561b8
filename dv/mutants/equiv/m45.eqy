# The extra loop pass writes entries beyond both arrays, which elaboration
# drops. Only registers and ports are matched: a partition per named net
# took several minutes, and the module holds no black box whose pins would
# then go unmatched. The stream signature's XOR tree is beyond the SAT
# strategy, so it falls to pdr after a short time-out.
[gold]
read_slang gold_rtl/cnm_pkg.sv gold_rtl/cnm_rec_pkg.sv gold_rtl/cnm_misr.sv gold_rtl/cnm_rec_queue.sv --top cnm_rec_queue -D SYNTHESIS
prep -top cnm_rec_queue

[gate]
read_slang rtl/cnm_pkg.sv rtl/cnm_rec_pkg.sv rtl/cnm_misr.sv rtl/cnm_rec_queue.sv --top cnm_rec_queue -D SYNTHESIS
prep -top cnm_rec_queue

[match *]
nodefault
gold-match *_r
gold-match o_*
gold-match i_*

[strategy sat]
use sat
depth 1
timeout 20

[strategy pdr]
use sby
engine abc pdr
