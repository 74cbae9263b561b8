Cache controller model for logic BIST
=====================================

The logic BIST tests need a controller with real scan paths behind the
``o_cc_*`` ports, so the testbench carries a small scan-inserted controller,
``cnm_cc_model`` in ``dv/lbist``. It looks up host requests in the tag arrays
of one bank through the tag port, keeps a pseudo-LRU and an ownership state
per way, reads the hit way through the data port and counts the lookups. Its
1,021 scan flops sit in 32 paths of unequal length. Control points sit on the
tag compares and observation points on the compares and the tag request, and
a test-mode bypass replaces the tag read data, as a controller team would do
for the random-pattern-resistant compares. Two X sources reach known paths.

This page is the model's specification. The scan netlist in ``dv/lbist`` and
the behavioural capture function of the reference model are both written
from it, apart from each other.

Ports
-----

======================= ====== ===================================================
Port                    Dir    Description
======================= ====== ===================================================
``i_clk``               in     Free-running cache clock
``i_cc_clk``            in     Controller clock from the root clock gate
``i_rst``               in     ``o_cc_rst``, synchronous, active high
``i_test_mode``         in     ``o_cc_test_mode``
``i_scan_en``           in     ``o_cc_scan_en``
``i_tp_en``             in     ``o_cc_tp_en``
``i_scan_in[31:0]``     in     ``o_cc_scan_in``
``o_scan_out[31:0]``    out    to ``i_cc_scan_out``
``i_host_valid``        in     host lookup request
``i_host_write``        in     1 for a write lookup
``i_host_set[6:0]``     in     set of the request
``i_host_tag[25:0]``    in     tag of the request
``o_host_done``         out    a lookup result is valid
``o_host_hit``          out    the lookup hit
``o_host_way[3:0]``     out    hit way
``o_tag_req``           out    tag port request (``tag_req_t``) of its bank
``i_tag_ready``         in     tag port ready
``i_tag_rdata``         in     tag port read data (``tag_rdata_t``)
``o_dat_req``           out    data port request (``dat_req_t``) of its bank
``i_dat_ready``         in     data port ready, unused by the model
``i_dat_rdata``         in     data port read data
======================= ====== ===================================================

All scan flops and the register file are clocked by ``i_cc_clk``. The
free-running X source below is clocked by ``i_clk``.

State
-----

Every scan flop is in the list below, which is also the stitch order. Multi-bit
fields are listed least significant bit first, and a structure's fields in the
order given. Field *R[i]* is the *i*-th flop of the list.

============ ======= ============ ================================================
Name         Flops   R index      Content
============ ======= ============ ================================================
``hreq``     35      0 to 34      host request register: valid, write, set[6:0],
                                  tag[25:0]
``queue[e]`` 4 x 35  35 to 174    request queue entry *e* = 0 to 3, each valid,
                                  write, set[6:0], tag[25:0]
``wr_ptr``   2       175 to 176   queue write pointer
``rd_ptr``   2       177 to 178   queue read pointer
``count``    3       179 to 181   queue entries held
``lk``       35      182 to 216   lookup register: valid, write, set[6:0], tag[25:0]
``byp[w]``   16 x 26 217 to 632   test-mode tag of way *w* = 0 to 15
``res``      8       633 to 640   result register: valid, hit, way[3:0], multi,
                                  write
``plru[t]``  16 x 15 641 to 880   pseudo-LRU tree *t* = 0 to 15, node bits 0 to 14
``own[w]``   16 x 2  881 to 912   ownership state of way *w*
``dreq``     15      913 to 927   data request register: valid, write, way[3:0],
                                  addr[8:0]
``count16``  16      928 to 943   lookup counter
``rdsum``    8       944 to 951   fold of the data read responses
``cp[w][g]`` 48      952 to 999   control point flops, way *w* = 0 to 15 major,
                                  group *g* = 1 to 3 minor
``obs[k]``   9       1000 to 1008 observation point flops, *k* = 0 to 8
``xcap``     4       1009 to 1012 capture of the free-running X source
``xrd``      8       1013 to 1020 read of the unscanned register file
============ ======= ============ ================================================

Two more pieces of state are not scanned and not reset: the register file
``xrf`` of four 8-bit words, and ``xnf``, a 7-bit LFSR on ``i_clk`` that steps
every cycle as ``{xnf[5:0], xnf[6] ^ xnf[5]}``.

Scan paths
----------

Path *c* holds the flops ``R[start_c]`` to ``R[start_c + L_c - 1]`` in that
order, flop 0 at ``i_scan_in[c]`` and the last flop driving
``o_scan_out[c]``, with ``start_c`` the sum of the lengths of paths 0 to
*c* - 1. Paths 0 to 29 hold the 1,009 flops ``R[0]`` to ``R[1008]``, with
``L_c = 30 + (c mod 8)``, plus 1 for *c* < 10, so the lengths run from 30 to
38. Path 30 is ``xcap`` (4 flops) and path 31 is ``xrd`` (8 flops). The
longest is path 7 with 38 flops, so SHIFT must be at least 38. For example,
path 0 holds ``R[0]`` to ``R[30]`` and path 1 holds ``R[31]`` to ``R[62]``. Paths 30 and 31 capture X sources and are masked in every
passing session (MASK 0xC0000000).

Every scan flop takes ``i_scan_in`` or its path neighbour when ``i_scan_en``
is 1, and its next value below otherwise. ``i_rst`` acts on the next value
only: with ``i_rst`` at 1 and ``i_scan_en`` at 0 the fields ``hreq``, ``queue``,
``wr_ptr``, ``rd_ptr``, ``count``, ``lk``, ``res``, ``plru``, ``own``,
``dreq``, ``count16`` and ``rdsum`` take 0, and ``byp``, ``cp``, ``obs``,
``xcap`` and ``xrd`` take their next values as usual.

Next values
-----------

The names below are the present values. ``tm`` is ``i_test_mode`` and ``tp``
is ``i_tp_en``. Arithmetic wraps at the field width.

Host inputs are held at 0 in test mode:

* ``hreq`` takes {``i_host_valid``, ``i_host_write``, ``i_host_set``,
  ``i_host_tag``} ANDed with ``~tm``.

Queue. ``full`` is ``count == 4``, ``push`` is ``hreq.valid & ~full``, ``head``
is ``queue[rd_ptr]`` and ``pop`` is ``(count != 0) & i_tag_ready``:

* with ``push``, ``queue[wr_ptr]`` takes {1, ``hreq.write``, ``hreq.set``,
  ``hreq.tag``}. With ``pop``, ``queue[rd_ptr].valid`` takes 0 unless the push
  writes the same entry. Other entries keep their values.
* ``wr_ptr`` takes ``wr_ptr + push``, ``rd_ptr`` takes ``rd_ptr + pop`` and
  ``count`` takes ``count + push - pop``.
* ``o_tag_req`` is combinational: ``valid`` = ``count != 0``, ``wstrb`` = 0,
  ``set`` = ``head.set``, ``wdata`` = 0.
* ``lk`` takes {``pop``, ``head.write``, ``head.set``, ``head.tag``}.

Tag compare. The read data of way *w* is ``rd[w] = i_tag_rdata[w / 4]`` bits
``26*(w mod 4) + 25`` down to ``26*(w mod 4)``. The compare sees
``tag_in[w] = tm ? byp[w] : rd[w]``, which is the test-mode bypass. The tag bits
form four groups, G0 = bits 6:0, G1 = 13:7, G2 = 19:14 and G3 = 25:20:

* ``eq_g[w][g]`` is 1 when ``tag_in[w]`` and ``lk.tag`` are equal in group *g*,
* ``eqc[w][g] = eq_g[w][g] | (tp & cp[w][g])`` for *g* = 1 to 3, the OR-type
  control points,
* ``eq[w] = eq_g[w][0] & eqc[w][1] & eqc[w][2] & eqc[w][3]``,
* ``hit = lk.valid & (eq != 0)``, ``way`` is the lowest *w* with ``eq[w]`` (0
  when none), and ``multi = lk.valid`` and at least two bits of ``eq`` set.

Result and bypass:

* ``res`` takes {``lk.valid``, ``hit``, ``way``, ``multi``, ``lk.write``}.
  ``o_host_done``, ``o_host_hit`` and ``o_host_way`` are ``res.valid``,
  ``res.hit`` and ``res.way``.
* ``byp[w]`` takes ``rd[w]`` when ``lk.valid``, otherwise it keeps its value.
  It therefore holds the last tag read, and only scan gives it other values.

Pseudo-LRU. Tree ``t = lk.set[3:0]`` has node bits 0 to 14. Node *n* has
children 2\ *n* + 1 (left) and 2\ *n* + 2 (right), and nodes 15 to 30 are the
leaves of ways 0 to 15. The victim walk starts at node 0 and goes left at a
node bit of 0 and right at 1. The path to way *w* goes right at depth *d*
when bit 3 - *d* of *w* is 1. ``target = hit ? way : victim(plru[t])``. When
``lk.valid`` is 1, every node bit on the path to ``target`` takes 1 where the
path goes left and 0 where it goes right, so the next victim walk turns away
from ``target``. Other node bits and trees keep their values.

Ownership. The states are 0 invalid, 1 shared, 2 device and 3 pending. When
``lk.valid`` is 1, ``own[target]`` takes 2 on a write hit, 1 on a read hit of
an invalid way, 3 on a miss, and keeps its value on a read hit of another
state. Every other way (every way when ``lk.valid`` is 0) in state 3 takes
state 1, which stands for its fill completing, and any other state is kept.

Data request and counter:

* ``dreq`` takes {``hit``, ``lk.write``, ``way``, {``lk.set``, ``lk.tag[1:0]``}}.
* ``o_dat_req`` is ``valid`` = ``dreq.valid``, ``write`` = ``dreq.write``,
  ``way`` = ``dreq.way``, ``addr`` = ``dreq.addr`` and ``wdata`` = eight
  copies of ``count16``.
* ``count16`` takes ``count16 + res.valid``.
* ``rdsum`` takes ``rdsum`` XOR the XOR of the 16 bytes of ``i_dat_rdata``.

X sources:

* when ``res.valid`` is 1, ``xrf[count16[1:0]]`` takes {``res.write``,
  ``res.multi``, ``res.way``, ``res.hit``, ``res.valid``} (bit 7 down to bit
  0),
* ``xrd`` takes ``xrf[lk.set[1:0]]``,
* ``xcap`` takes ``xnf[3:0]``.

Test points. ``cnm_tp_ctrl`` and ``cnm_tp_obs`` from ``rtl/`` hold the flops
``cp`` and ``obs``:

* ``cp[w][g]`` keeps its value (the control point flop holds outside scan),
* ``obs[k]`` for *k* = 0 to 7 takes the XOR of ``eq_g[2k][0..3]`` and
  ``eq_g[2k+1][0..3]``,
* ``obs[8]`` takes the XOR of ``o_tag_req.valid`` and ``o_tag_req.set[6:0]``.

In a session
------------

While the logic BIST runs, the bank ports are not ready and return zero read
data, so ``i_tag_ready`` is 0, ``rd[w]`` is 0 and ``i_dat_rdata`` is 0, and
``tm`` holds the host inputs at 0. A capture therefore applies the next values
above with those inputs. Some faults cannot be seen in a session by
construction: the stuck-at-0 faults of the tag read data, which the bypass
replaces at the compares, of the ``pop`` logic and of the byte fold into
``rdsum``, because those inputs are 0 in a session, and every fault that
reaches only ``xcap`` and ``xrd``. Their stuck-at-1 faults are seen through
``byp``, ``lk`` and ``rdsum``. The fault grading lists the untestable faults
by cause.
